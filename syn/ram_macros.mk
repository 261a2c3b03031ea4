# PDK RAM macros that the RAM wrappers may tile (rtl/common/lao_ram_pkg.sv). Synthesis, layout
# and gate-level simulation take every one of them, whichever shapes the build holds.
RAM_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram7_64x256 fakeram_256x64 \
              fakeram7_128x64 fakeram7_256x32 fakeram_512x8 fakeram_32x46 \
              fakeregfile_64x64 fakeregfile_32x46
