Memories
========

Every RAM of the design sits behind one of two wrappers in ``rtl/common``. An array of 4,096 bits
or less is kept in flops. A larger one is built from a grid of the ASAP7 PDK's RAM macros, tiled in
width and in depth, and the same grid is simulated, synthesized and laid out.

.. list-table:: Wrappers
   :header-rows: 1

   * - wrapper
     - ports
     - behaviour
     - macros
   * - ``lao_ram_sp``
     - ``en``, ``we``, ``addr``, ``wdata``, ``rdata``
     - a read on ``en`` without ``we`` gives its word on ``rdata`` in the next cycle, which holds
       it until the next read
     - ``fakeram7_*`` and ``fakeram_*``, single port, no write mask
   * - ``lao_ram_1r1w``
     - ``re``, ``raddr``, ``rdata``, ``we``, ``waddr``, ``wdata``
     - as above on ``re``; a read of the word written in the same cycle returns the old contents
     - ``fakeregfile_64x64`` and ``fakeregfile_32x46``, one read and one write port

Neither wrapper is reset. A word that was never written reads as whatever the macro or the flops
held at power-up.

Choice of macro
---------------

``lao_ram_pkg`` lists the macros that the wrappers may use with their depth, width and outline. For
each array shape the wrapper takes the macro whose grid covers the least area, counting the 2 um
placement halo around every tile, because the halo is most of the area of the small register files.
The unused bits of the last column are written with zeros and never read. Depth tiling enables
only the row that holds the address and selects the read row with the registered upper address
bits.

.. list-table:: Arrays of the default build
   :header-rows: 1

   * - array
     - shape
     - macro
     - grid (rows x columns)
   * - loop state (``lao_trk``)
     - 32 x 1,866, 1R1W
     - ``fakeregfile_32x46``
     - 1 x 41
   * - loop queue (``lao_trk_queue``)
     - 32 x 807, 1R1W
     - ``fakeregfile_32x46``
     - 1 x 18
   * - command queues (``lao_ctl_cmdq``)
     - 96 x 361, 1R1W
     - ``fakeregfile_64x64``
     - 2 x 6
   * - loop settings (``lao_ctl_loop``)
     - 48 x 341, 1R1W
     - ``fakeregfile_64x64``
     - 1 x 6
   * - record FIFO (``lao_ctl_ofifo``)
     - 512 x 65, 1R1W
     - ``fakeregfile_64x64``
     - 8 x 2
   * - code store of the replay (``lao_acq_replay``)
     - 256 x 64, 1R1W
     - ``fakeregfile_64x64``
     - 4 x 1
   * - request table (``lao_acq``)
     - 32 entries, 1R1W
     - ``fakeregfile_32x46``
     - 1 x 4
   * - code RAMs (``lao_rep``), snapshot and grid RAMs (``lao_acq``)
     - 256 x 256, single port
     - ``fakeram7_256x256``
     - 1 x 1 each

Synthesis removes a macro whose outputs are never read, and the equivalence check then finds a box
of the RTL that the netlist lacks. An array must therefore hold only bits that are read. The loop
queue stores the dump fields that the loop processor uses and leaves out the very-early and
very-late taps and the saturation flag (the data taps too in a build without them), which the
datapath sees as zero.

Macro behaviour
---------------

The PDK defines the macro output only in the cycle after a read. After an idle cycle, and on the
single-port macros after a write, it is undefined. Each wrapper therefore registers that a read
took place and keeps the word it returned, and ``rdata`` selects the macro output in the cycle
after a read and the kept word otherwise. This costs one flop per data bit.

The register file samples its read word at the clock edge before a write of the same edge lands,
as the PDK's own model does, so the old contents of the 1R1W contract come from the macro with no
bypass. Both of its clock pins are tied to ``clk``. The write mask is held at all ones.

Models and lists
----------------

- ``rtl/macros`` holds a pin list of every macro. Lint and synthesis lint read these as empty
  boxes, and synthesis takes the macros from their Liberty files.
- ``dv/macros`` holds our own behavioural models, listed in ``dv/macros/macros.f``. Every
  simulation file list reads them, as does gate-level simulation. The models drive random data
  where the PDK leaves the output undefined, so a wrapper that used it would fail in two-state
  runs too.
- ``syn/ram_macros.mk`` names every macro of ``lao_ram_pkg``. Synthesis, the layout settings
  (``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``) and the synthesis figures take it from there.
- The formal proofs define ``LAO_RAM_ARRAY``, which keeps the 1R1W wrapper a plain array at every
  size, so that their peeks reach the stored word. The tiling is checked by the ``ram`` unit test.

A new macro needs an entry in ``lao_ram_pkg``, an arm in the tiling module, a pin list, a model,
and its name in ``dv/macros/macros.f`` and ``syn/ram_macros.mk``.

Layout
------

The register files have every signal pin on one vertical edge, on M4 at every second track, with
their own M4 supply rectangles in the same rows. In ``fakeregfile_32x46`` and ``fakeregfile_64x64``
the rectangles end 72 nm from the pins. In ``fakeregfile_128x64`` they end 24 nm from the pins, so
every wire that lands on a pin breaks the M4 spacing and end-of-line rules against the supply. A
command queue block built from six of these left 572 router violations, 533 of them on M4 at the
pin edges, and 1,286 with a 10 um placement halo, so the cause is the macro and not its
surroundings. The wrappers therefore never choose ``fakeregfile_128x64``, and it is not in the
macro lists.

These macros route with no violation in the layouts of this release:

.. list-table::
   :header-rows: 1

   * - macro
     - layouts
   * - ``fakeregfile_64x64``
     - ``make pnr-cmdq`` (12), ``make pnr-ctl`` (16), ``make pnr-acq`` (4), ``make pnr-reduced``
       (16)
   * - ``fakeregfile_32x46``
     - ``make pnr-trk`` (59), ``make pnr-ctl`` (8), ``make pnr-acq`` (4), ``make pnr-reduced`` (67)
   * - ``fakeram7_256x256``
     - ``make pnr-acq`` (26), ``make pnr-reduced`` (3)

Global routing of the loop unit at 40 % utilization failed beside its 18 queue register files,
from the number of nets that cross into that corner rather than from pin access. At 30 % it
routes.
