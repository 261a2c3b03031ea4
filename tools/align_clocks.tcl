# The port delays of the SDC are on a virtual clock. This keeps its latency equal to the arrival of
# the clock tree at the registers from floorplan on, and the setting is kept in the database for the
# later stages.
align_virtual_clocks -follow
