Tealby-ME implementation results
================================

The small, large and tile builds are synthesized as whole blocks at the ASAP7
slow corner for 384 MHz (2,604 ps), with every unit kept as a module of its
own. tme_tile2 is synthesized around its two engines, whose netlist is the
tile build's. The layout is made unit by unit from each unit's module in the
small build's netlist, or from the unit synthesized alone, with one config
(``syn/config.mk``) and one SDC (``syn/tme.sdc``) for every unit. The figures
below are those of the current RTL, and each names the make target that
measured it. The throughput and accuracy figures are given in the README.

Synthesis
---------

``make synth`` aims at 85% of the period and writes a table per unit
(``units.txt`` in its output folder). Units placed twice, one per lane, are
counted together.

.. list-table:: Small build by unit (``make synth-small``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area, um2
     - Registers
     - Macros
     - Macro bits
   * - tme_regs
     - 23,305
     - 4,124
     - 6,338
     - 1
     - 8,192
   * - tme_rd
     - 24,133
     - 4,060
     - 6,277
     - 2
     - 16,384
   * - tme_win
     - 45,247
     - 41,709
     - 9,253
     - 20
     - 851,968
   * - tme_hv
     - 102,028
     - 40,722
     - 19,935
     - 356
     - 603,008
   * - tme_sad
     - 15,304
     - 2,079
     - 2,274
     - 0
     - 0
   * - tme_seq
     - 3,864
     - 530
     - 672
     - 0
     - 0
   * - tme_mvp
     - 74,413
     - 13,354
     - 16,820
     - 10
     - 81,920
   * - tme_fme
     - 283,627
     - 61,340
     - 40,094
     - 73
     - 598,016
   * - tme_out
     - 9,408
     - 1,488
     - 2,505
     - 0
     - 0
   * - top glue
     - 5,159
     - 749
     - 1,428
     - 0
     - 0
   * - Total
     - 586,488
     - 170,156
     - 105,596
     - 462
     - 2,159,488


.. list-table:: Large build by unit (``make synth-large``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area, um2
     - Registers
     - Macros
     - Macro bits
   * - tme_regs
     - 24,001
     - 4,230
     - 6,353
     - 1
     - 8,192
   * - tme_rd
     - 24,511
     - 4,109
     - 6,405
     - 2
     - 16,384
   * - tme_win
     - 392,837
     - 169,985
     - 21,289
     - 1,584
     - 2,802,688
   * - tme_hv
     - 247,206
     - 112,374
     - 43,608
     - 1,084
     - 1,842,688
   * - tme_sad
     - 92,434
     - 12,242
     - 9,844
     - 0
     - 0
   * - tme_seq
     - 7,833
     - 1,072
     - 1,344
     - 0
     - 0
   * - tme_mvp
     - 307,072
     - 51,559
     - 72,114
     - 28
     - 229,376
   * - tme_fme
     - 2,024,391
     - 393,391
     - 271,844
     - 434
     - 1,916,928
   * - tme_bi
     - 144,414
     - 25,164
     - 36,608
     - 8
     - 32,768
   * - tme_out
     - 12,724
     - 2,001
     - 3,298
     - 0
     - 0
   * - top glue
     - 6,905
     - 988
     - 1,838
     - 0
     - 0
   * - Total
     - 3,284,328
     - 777,114
     - 474,545
     - 3,141
     - 6,849,024

.. list-table:: Tile build by unit (``make synth-tile``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area, um2
     - Registers
     - Macros
     - Macro bits
   * - tme_regs
     - 23,866
     - 4,211
     - 6,353
     - 1
     - 8,192
   * - tme_rd
     - 24,480
     - 4,109
     - 6,405
     - 2
     - 16,384
   * - tme_win
     - 490,969
     - 224,524
     - 26,072
     - 2,136
     - 3,791,872
   * - tme_hv
     - 260,626
     - 124,908
     - 45,004
     - 1,240
     - 2,092,288
   * - tme_sad
     - 92,434
     - 12,242
     - 9,844
     - 0
     - 0
   * - tme_seq
     - 7,683
     - 1,062
     - 1,344
     - 0
     - 0
   * - tme_mvp
     - 307,042
     - 51,660
     - 72,114
     - 28
     - 229,376
   * - tme_fme
     - 2,027,502
     - 393,464
     - 271,844
     - 434
     - 1,916,928
   * - tme_bi
     - 144,107
     - 25,174
     - 36,692
     - 8
     - 32,768
   * - tme_out
     - 12,582
     - 2,004
     - 3,298
     - 0
     - 0
   * - top glue
     - 6,934
     - 990
     - 1,838
     - 0
     - 0
   * - Total
     - 3,398,225
     - 844,348
     - 480,808
     - 3,849
     - 8,087,808

The slacks below are taken before layout repair, with an ideal clock and wires
estimated by fan-out.

.. list-table:: Whole-block timing at 384 MHz
   :header-rows: 1

   * - Build
     - Worst setup slack, ps
     - Worst endpoint
     - Cells
     - Run
     - Measured by
   * - Small
     - +122.6
     - APB read data register, from ``apb_req_i`` (``tme_regs``)
     - 586,488
     - 104 s of CPU time, 1.8 GB
     - ``make synth-small``
   * - Large
     - +58.6
     - write data of the refinement table RAM (``tme_fme``)
     - 3,284,328
     - 749 s of CPU time, 9.2 GB
     - ``make synth-large``
   * - Tile
     - +27.8
     - SATD accumulator register of the refinement tracker (``tme_fme``)
     - 3,398,225
     - 709 s of CPU time, 9.5 GB
     - ``make synth-tile``
   * - tme_tile2, its own logic with the engines as black boxes
     - +766.8
     - response select register to ``apb_rsp_o``
     - 44
     - 0.35 s of CPU time, 82 MB
     - ``make synth-tile2``

Synthesis's own estimate of the layout, with the clock tree and the buffers
that repair will add, meets the clock with 393 ps to spare in the small
build, 274 ps in the large one and 202 ps in the tile build.

All three builds meet the clock before repair, with no negative slack
anywhere. Two structures keep the large and tile builds there. The
interpolator's vertical pass registers four sums of two taps and adds them in
the next stage, and every output row takes its own kept copy of the vertical
phase. tme_rd's reservation count takes ARREADY through its own kept copy of
the AR valid rather than from the grant, which drives every AR register, and
a burst returns its credit a cycle after its last beat, so the R channel
does not reach the count. The count has +670.4 ps in the small build,
+666.3 ps in the large build and +695.8 ps in the tile build (``make
synth-small``, ``make synth-large``, ``make synth-tile``). Note that a path
whose RTL does not change can move by up to about 60 ps between two
syntheses of a changed block.

The SATD block of each refinement slot registers the 4-point transforms of
the rows apart from those of the columns, because the residual, its clip and
all four butterfly levels of a 4x4 transform do not fit in one cycle behind
the interpolator's output in the large build.
``tme_fme`` is the bulk of the large build (2.0 M of 3.3 M cells), and its
eight interpolators make up about half of it. Because of its peak memory, the
large run must have no other large job beside it, and neither must the tile
build's run.

tme_tile2 holds two engines of the tile build, so a synthesis of the whole
would need about twice the memory of the large build's run (9.2 GB), which a
machine shared with layouts cannot spare. We synthesize it with both engines
as black boxes (``make synth-tile2``), which builds only the block's own
logic: the APB address decode, the register that remembers the addressed
engine, the response multiplexer and the OR of the two interrupts. The AXI and
record ports pass straight through. Synthesis has no timing of an engine at
its pins, so the paths through the block into and out of an engine are not
timed as a whole. Only PSEL passes through logic of the block on its way into
an engine (two gates of the decode), and only the response and the interrupt
on their way out. A timing of the block with the tile build's netlist in both
engines did not finish on a shared machine (17.0 GB after six minutes), so the
block has no timing as a whole.

In ``tme_fme`` each refinement patch RAM is cut by macro columns into pieces
of at most seven macros, and every piece has its own registers for the read
and write enables and addresses, which the issue and loader logic present a
cycle ahead. A single driver for the read address of all 20 macros of a RAM
missed the clock by about 640 ps.

A unit can also be synthesized alone, with half the period on every port
(``SYNTH_TOP``, and ``SYNTH_PARAMS=Cfg=tme_pkg::TmeCfgLarge`` for a unit of
the large build). Such a run writes into a folder of its own below the
build's. tme_seq and tme_out have no path from an input port straight to an
output port. In tme_fme the only such path left runs from ``abort_i`` to
``tok_ready_o``, under the abort's split of the period in the SDC. The blocks
of tme_fme are synthesized with ``DESIGN_NAME`` set to their own names, which
selects the split of the patch read (see Port budgets below).

A slot synthesized alone is built down to the aim of 85% of the period, with
ripple adders in the interpolator, so its slack near +300 ps shows that aim
rather than the depth of the logic. tme_win of the large build misses the
clock alone, by 32.1 ps from the state of a lane's strip fetch into its
address register, a path that meets the clock in the whole-block run of
``make synth-large``.

.. list-table:: Units synthesized alone
   :header-rows: 1

   * - Unit
     - Small build slack, ps
     - Large build slack, ps
     - Measured by
   * - tme_win
     - (not run alone)
     - -32.1 (396,371 cells)
     - ``make synth-large SYNTH_TOP=tme_win``
   * - tme_fme around its hardened blocks, which stay black boxes
       (``DESIGN_NAME=tme_fme`` selects its port budgets)
     - +241.3 (99,857 cells)
     - (not run alone)
     - ``make synth-small SYNTH_TOP=tme_fme``
   * - tme_fme_patch_ram, one patch RAM of the small build
     - +473.2 (2,787 cells, 20 macros)
     - (not a block)
     - ``make synth-small SYNTH_TOP=tme_fme_patch_ram``
   * - tme_fme_interp
     - +176.6 (149,165 cells)
     - (not a block)
     - ``make synth-small SYNTH_TOP=tme_fme_interp``
   * - tme_fme_satd
     - +185.5 (35,990 cells)
     - (not a block)
     - ``make synth-small SYNTH_TOP=tme_fme_satd``
   * - tme_fme_slot, one refinement slot, at the SATD row register
     - +293.2 (184,342 cells)
     - +317.4 (206,450 cells)
     - ``make synth-small SYNTH_TOP=tme_fme_slot``, and the same for large
   * - tme_mvp, with the stages of synthesis kept
     - +133.9 (76,480 cells)
     - (not run alone)
     - ``DESIGN_NAME=tme_mvp make synth-small SYNTH_TOP=tme_mvp``
   * - tme_bi, with the stages of synthesis kept
     - (not in the small build)
     - +358.1 (146,028 cells)
     - ``DESIGN_NAME=tme_bi make synth-large SYNTH_TOP=tme_bi``, with the
       large configuration
   * - tme_seq
     - +294.5 (3,789 cells)
     - +297.5 (3,853 cells)
     - ``make synth-small SYNTH_TOP=tme_seq``, and the same for large
   * - tme_out
     - +257.1 (9,715 cells)
     - +214.3 (12,805 cells)
     - ``make synth-small SYNTH_TOP=tme_out``, and the same for large

Layout
------

``make pnr UNIT=... BUILD=small`` cuts one unit's module out of the
synthesized block and lays it out with the stock OpenROAD flow, and ``make
equiv`` proves the routed netlist equal to the unit's RTL. Every unit is timed
at the slow (WC) and fast (BC) corners. The layout report
(``syn/layout_report.py``) fails on a missing figure or report line, a router
violation, an unrouted net, a negative setup, hold, recovery or removal slack,
a slew or capacitance violation, or a min input reference later than the
unit's earliest register clock at either corner (see Port budgets).
Design-rule repair aims 20% inside the slew and capacitance limits, because
the extracted wires after routing load the drivers more than the placement
estimate does.

tme_bi exists only in the large build. It is synthesized alone first, where
the design name selects its port budgets, and laid out with ``BUILD=large``::

   DESIGN_NAME=tme_bi make synth-large SYNTH_TOP=tme_bi SYNTH_PARAMS=Cfg=tme_pkg::TmeCfgLarge
   make pnr UNIT=tme_bi BUILD=large

tme_mvp is synthesized alone in the same way, with the inner stages of
synthesis kept for the equivalence checker, which takes them as hints (Team
tools, Equivalence, gives the commands). Synthesis merges, removes or fixes
about 520 of its registers (constant low bits of the costs, sign bits, bits
that nothing reads), and without the hints the checker finds no relation
between the registers of the routed netlist and the RTL within 7,200 s. The
stages of the whole block cannot serve a unit's check.

Port budgets
~~~~~~~~~~~~

Every unit port takes half the period on each side, so two units that meet at
a port never assume more than one period between them. Three boundaries split
the period differently, and one path is split in three, each with its reason
in the SDC:

.. list-table::
   :header-rows: 1

   * - Boundary
     - Driver
     - Receiver
     - Reason
   * - Final-prediction valid, tme_fme to tme_bi
     - 20%
     - 80%
     - The driver sends a flop's output straight to the port, and tme_bi
       passes it into ``ready_o`` in the same cycle.
   * - Abort, tme_regs to every unit
     - 20%
     - 80%
     - The driver sends a flop's output straight to the port.
   * - Window data, tme_win to tme_fme
     - 80%
     - 20%
     - tme_win selects, shifts and pads a RAM read on its way to the port,
       while tme_fme lands every sample straight in a register.
   * - Patch read, tme_fme_patch_ram through the half select of
       tme_fme_patches to tme_fme_interp (``patch_i``, ``frac_x_i``)
     - 30%, and 10% for the select and the wires in tme_fme
     - 60%
     - The RAM block sends its macros' outputs straight to its port, but
       through its own clock tree (320 ps at WC). The first four taps of the
       horizontal pass missed half the period by 90 ps in synthesis.

One input of tme_regs has logic of tme_top in front of it that no port
budget counts. tme_top works out ``job_ended_i`` from the B handshake and
TREADY at the block's ports through two glue cells (about 100 ps). The SoC
takes half the period before those ports, and the layout of tme_regs gives
``job_ended_i`` the other half, so neither budget holds the two cells. The
whole-block synthesis times the path as it stands. Its worst path through
``job_ended_i``, from BVALID into the interrupt register of tme_regs, has
+720.8 ps to spare (``make synth-small``), which covers them.

The minimum input delay of a unit counts a fast clock-to-Q (32 ps) from the
earliest clock arrival at any register clock pin of the unit, flops and RAM
macros alike, at each corner. In the whole block the neighbour that drives the
port hangs on the same balanced tree, so its output cannot change sooner, and
every capture register of the unit is checked against that. Before the clock
tree every arrival is ideal and any register serves. After it,
``syn/repair_hold.tcl`` finds the earliest register clock pin at WC and at BC
and sets the delay from both before its hold repair, so the earlier of the two
holds at each corner. The detailed routes move the arrivals by up to a few
picoseconds, which can make another pin the earliest, so the final checks
(``syn/layout_checks.tcl``) anchor the delay again on the extracted wires
before they take any slack. Note that the clock uncertainty of 50 ps also
applies to hold, so every unit still buffers its short paths.

The SoC asserts ``rst_ni`` asynchronously and releases it on the clock, so the
release must reach every clear and set pin within the cycle. In the layouts
``rst_ni`` takes the same input delays as any other input, and recovery and
removal are timed and repaired at every such pin. Synthesis keeps the release
as a false path, because the netlist of the whole block has no buffer tree on
this net, and that one far-missed path would relax the whole clock. The SDC
tells the layout from synthesis by ``RESULTS_DIR``, which the flow exports to
every step and synthesis does not know.

Unit layouts
~~~~~~~~~~~~

Every layout in the table was made with this revision's SDC, in which
``rst_ni`` is timed and the min input delay counts from the earliest register
clock. tme_regs and tme_out were cut from this revision's ``make
synth-small`` run (+122.6 ps). The other units of the small build were cut
from an earlier ``make synth-small`` run (+136.9 ps), whose RTL differs from
this revision's only in tme_regs, tme_out, tme_top and the drain bounds of
the package configurations, which no unit reads. ``make equiv`` proved every
routed netlist equal to this revision's RTL. tme_mvp and the blocks of
tme_fme were cut from their own syntheses (Units synthesized alone), and
tme_bi from ``make synth-large SYNTH_TOP=tme_bi`` (146,028 cells,
+358.1 ps).

The slacks are those of the final timing on the extracted wires (``make pnr``
and its ``summary.txt``), with the min input delay anchored at the earliest
register clock of that timing. The column of that clock gives its arrival at
WC and at BC, which is also the reference of the inputs' min delay in every
row. Recovery and removal are the checks of ``rst_ni`` at the clear and set
pins of the flops.

.. list-table:: Unit layouts (``make pnr``, ``make equiv``)
   :header-rows: 1

   * - Unit
     - Instances
     - Router DRC
     - Setup slack WC / BC, ps
     - Hold slack WC / BC, ps
     - Recovery slack WC / BC, ps
     - Removal slack WC / BC, ps
     - Earliest register clock WC / BC, ps
     - Slew / cap violations
     - Routed netlist equal to RTL
   * - tme_regs
     - 72,516
     - 0
     - 127.2 / 284.5
     - 59.1 / 4.9
     - 784.3 / 1,044.8
     - 141.0 / 56.9
     - 48.7 / 35.2
     - 0 / 0
     - yes, in 5 s
   * - tme_seq
     - 11,203
     - 0
     - 100.0 / 709.9
     - 42.3 / 6.2
     - 1,097.6 / 1,181.1
     - 64.1 / 23.3
     - 85.9 / 49.0
     - 0 / 0
     - yes, in 7 s
   * - tme_out
     - 28,618
     - 0
     - 253.6 / 795.0
     - 42.7 / 6.2
     - 1,044.5 / 1,159.8
     - 49.1 / 15.4
     - 95.7 / 58.8
     - 0 / 0
     - yes, in 2 s
   * - tme_sad
     - 42,611
     - 0
     - 406.4 / 855.3
     - 54.1 / 6.6
     - 1,254.9 / 1,260.3
     - 55.7 / 19.0
     - 113.7 / 63.5
     - 0 / 0
     - yes, in 3 s
   * - tme_rd
     - 64,899
     - 0
     - 352.3 / 830.8
     - 69.0 / 4.7
     - 995.5 / 1,143.3
     - 117.1 / 45.6
     - 66.1 / 41.0
     - 0 / 0
     - yes, in 45 s
   * - tme_hv
     - 376,008
     - 0
     - 13.9 / 673.4
     - 62.7 / 8.6
     - 816.2 / 1,074.1
     - 222.5 / 97.0
     - 202.4 / 125.6
     - 0 / 0
     - yes, in 32 s
   * - tme_bi (large build)
     - 421,596
     - 0
     - 277.0 / 618.7
     - 59.1 / 3.3
     - 726.1 / 1,025.5
     - 150.6 / 52.8
     - 148.2 / 93.9
     - 0 / 0
     - yes, in 271 s
   * - tme_win
     - 262,044
     - 0
     - 103.9 / 628.3
     - 9.2 / **-10.8**
     - 538.5 / 914.5
     - 139.4 / 54.4
     - 313.4 / 198.9
     - 0 / 0
     - yes, in 18 s
   * - tme_mvp
     - 252,212
     - 0
     - 122.1 / 723.3
     - 50.5 / 2.2
     - 814.9 / 1,057.0
     - 129.2 / 54.9
     - 177.4 / 107.3
     - 0 / 0
     - yes, in 72 s
   * - tme_fme around its hardened blocks (below)
     - 291,397 before fill
     - 39
     - no final timing
     - no final timing
     - no final timing
     - no final timing
     - no final timing
     - no final timing
     - no answer in 3,000 s (see below)

All units but tme_bi are of the small build. Every unit meets every limit
except tme_fme (see tme_fme and its hardened blocks) and tme_win, which
misses hold at BC (see Notes by unit). Removal is the tightest of the reset
checks, with 15.4 ps to 97.0 ps at BC, because ``rst_ni`` may change 32 ps
after the earliest register clock like any other input, and hold repair pads
the reset tree as it pads any input path. Recovery leaves at least 538 ps at
WC.

The earliest register clock is often a RAM macro's clock pin (tme_mvp,
tme_win), because the tree takes the macros' own insertion delay into account.
In seven of the twelve layouts with a final timing, the earliest pin on the
extracted wires is not the one that the hold repair after the clock tree
used, and the repair's pin reaches its clock up to 3.5 ps later (tme_mvp at
WC). The hold margins of the units cover that shift.

tme_fme and its hardened blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The small build's tme_fme is laid out around three hardened blocks, each of
which is synthesized, laid out and proved alone first. Every layout of the
unit as a whole (about 970,000 instances with 73 macros) left router
violations, the latest 5 minimum-step faults on M8, and its equivalence proof
gave no answer in 3,000 s, so the whole-unit layout is no longer made.

.. list-table:: Blocks of tme_fme in the small build
   :header-rows: 1

   * - Block
     - Placed
     - Holds
     - Macros
     - Cells after synthesis
   * - ``tme_fme_patch_ram``
     - 3 times, one layout for all
     - One RAM of the slot's patch buffer, its pieces' enable and address
       registers and the half select of its write data
     - 20
     - 2,787
   * - ``tme_fme_interp``
     - once
     - The interpolator
     - 0
     - 149,165
   * - ``tme_fme_satd``
     - once
     - The SAD and SATD of a region
     - 0
     - 35,990
   * - tme_fme itself
     - (top)
     - The table and result RAMs, the loader, issue, tracker and result
       logic, the half select of the patch read and the slot's delay lines
     - 13
     - 99,857

The cut follows the slot. Its patch buffer of 60 macros is too large for one
block, but its three RAMs are equal, so one layout of a RAM serves all three.
The interpolator and the SATD are hardened apart rather than wrapped in one
block. Each is well within the size of a block alone, the prediction that
passes between them leaves a register of the interpolator, so half the
period on each side is ample, and the interpolator's RTL changes more often,
which then leaves the SATD's layout and proof standing.

The blocks come first, in any order, and tme_fme last::

   for block in tme_fme_patch_ram tme_fme_interp tme_fme_satd; do
     DESIGN_NAME=$block make synth-small SYNTH_TOP=$block
     make pnr UNIT=$block BUILD=small
     make equiv UNIT=$block BUILD=small
   done
   DESIGN_NAME=tme_fme make synth-small SYNTH_TOP=tme_fme
   make pnr UNIT=tme_fme BUILD=small
   make equiv UNIT=tme_fme BUILD=small

The Makefile lists the blocks of tme_fme (``HARD_BLOCKS_small_tme_fme``).
Synthesis of tme_fme keeps them as black boxes, and its equivalence proof
keeps them as black boxes on both sides, as it does the macros. A block's
``make pnr`` also runs the flow's ``generate_abstract`` target, which writes
its abstract LEF and a Liberty timing model for each corner
(``NAME_WC.lib``, ``NAME_BC.lib``). tme_fme's layout reads these through
``ADDITIONAL_LEFS``, ``WC_LIB_FILES``, ``BC_LIB_FILES`` and ``ADDITIONAL_GDS``
in ``syn/config.mk`` and stops at once if one is missing. The flow's own
``BLOCKS`` setting is not used, because it expects typical, fast and slow
models where our corners are WC and BC. A change to a block's RTL therefore
means its own three steps and then the layout and proof of tme_fme again.

The layout finds a block's abstract by the name of its module in the
netlist, and the flow reads no parameters on an instance. The RTL therefore
gives the small build's blocks no parameters, so they take their defaults,
which are the small build's values. The large and tile builds pass their own.

A block's power grid ends in straps on M7, which are its power pins.
tme_fme has M7 straps of its own between the blocks and M8 straps across the
whole die, which meet the blocks' M7 straps (``syn/pdn_hier.tcl``). M8 straps
must cross a vertical layer to connect, so they are tied to M7 and not
straight to the M6 straps, which run the same way. The blocks route up to
M7 and tme_fme up to M9, so the wires between the far sides of two blocks
can cross them on M8 and M9.

.. list-table:: Layouts of tme_fme and its blocks (``make pnr``, ``make equiv``)
   :header-rows: 1

   * - Layout
     - Instances
     - Router DRC
     - Setup slack WC / BC, ps
     - Hold slack WC / BC, ps
     - Recovery slack WC / BC, ps
     - Removal slack WC / BC, ps
     - Earliest register clock WC / BC, ps
     - Slew / cap violations
     - Routed netlist equal to RTL
     - Layout time, peak memory
   * - ``tme_fme_patch_ram``
     - 75,868
     - 0
     - 124.0 / 366.1
     - 74.4 / 0.5
     - 931.7 / 1,107.6
     - 174.8 / 69.4
     - 141.0 / 80.0
     - 0 / 0
     - yes, in 2 s
     - 70 s, 0.7 GB
   * - ``tme_fme_interp``
     - 385,592
     - 0
     - 487.4 / 916.0
     - 51.3 / 7.2
     - 1,203.2 / 1,253.9
     - 121.0 / 39.8
     - 251.0 / 145.0
     - 0 / 0
     - yes, in 372 s
     - 10.4 minutes, 2.6 GB
   * - ``tme_fme_satd``
     - 87,115
     - 0
     - 312.7 / 813.5
     - 67.3 / 4.8
     - 965.9 / 1,126.8
     - 79.3 / 27.2
     - 122.7 / 73.4
     - 0 / 0
     - yes, in 35 s
     - 101 s, 0.7 GB
   * - tme_fme around the blocks
     - 291,397 before fill
     - 39, one of them a short between two nets, on which extraction stops
     - no final timing (-683.0 at WC after the repair after routing)
     - no final timing (+5.4 after that repair)
     - no final timing
     - no final timing
     - 127.9 / 78.5 after the clock tree
     - no final timing (329 pins at or over limits after that repair)
     - no answer in 3,000 s (see below)
     - 35.6 minutes, 8.5 GB

Instances count the fill and tap cells. A block's figures are those of its
layout alone, where its ports take the budgets of the SDC. The blocks were
laid out with ``PNR_JOBS=3``, two layouts at a time on a machine shared with
other work, and a block's layout time includes its abstract.

Every block is laid out clean and proved equal to its RTL, but tme_fme itself
does not close yet. With the patch RAMs in a row along the bottom, global
routing stopped with congestion (GRT-0116) after its 30 extra passes, on two
dies:

.. list-table:: Global routing of tme_fme (``make pnr UNIT=tme_fme BUILD=small``)
   :header-rows: 1

   * - Floorplan
     - Tracks over at the end
     - Crowding
   * - Die 600.5 um x 540 um, patch RAMs in a row 26 um apart, a channel of
       80 um below the interpolator
     - 234,523 (fails)
     - 14% of the die over 100%, up to 268% at the foot of a gap between
       two patch RAMs
   * - Die 699.8 um x 583.2 um, patch RAMs in a row about 60 um apart, a
       channel of 120 um
     - 126,733 (fails)
     - 6% of the die over 100%, up to 243% over the middle patch RAM near
       its lower edge, mostly on M8
   * - The same die, patch RAMs in a column on the west 25 um apart, a
       channel of 120 um to the interpolator (in ``syn/config.mk`` now)
     - 1,024 (passes)
     - 1.1% of the die over 100%, up to 111%, but see below

The crowding came from the blocks' pins. Each block's pins were placed by its
own layout, to suit the cells inside it, and each patch RAM has about 1,300
pins on each of its west, north and east edges. A bit of the write data has
its pin at the same place on all three RAMs, so in a row its wire runs along
the RAMs, over them on M8 and M9 or under them, and the loader's 2,560 such
wires did not fit there. In a column these wires run beside the RAMs.

The column does not close either. In this revision's run (``make pnr
UNIT=tme_fme BUILD=small``, 35.6 minutes, 8.5 GB, ``PNR_JOBS=3``, on a machine
shared with other work) detailed routing left 52 violations after 10 rounds,
and the repair after routing and ``finish_route`` left 39. These are 37
minimum-step faults on M8, one on M9 and one short on M6, where two nets
touch. Extraction stops at that short (RCX-0577), so the layout has no final
timing and no summary. Two runs of this revision gave the same figures. The
routed design missed setup by 683.0 ps at WC after five rounds of the repair
after routing (four kept, one undone), with hold met by 5.4 ps. 329 pins were
at or over their slew or load limits with the repair's margins, and 26 of them
over the library's own limits. The patch read is the reason. At the end of the repair after global
routing the worst path runs from the half select's read register
(``u_patches.read_buffer_q``) into the interpolator's ``patch_i`` and misses
setup by 358.9 ps, where the SDC gives the select and the wires 10% of the
period (260 ps), because the read of the top patch RAM comes from the top of
the column. The next step is to place the blocks' pins from tme_fme's
floorplan (the write and read data of a patch RAM on the edge that faces the
loader and the interpolator, and the patch inputs of the interpolator on the
edge that faces the RAMs), to stand the RAMs close around the interpolator,
and to lay out the blocks again.

After the clock tree the earliest register clock of tme_fme is that of a
result RAM, 127.9 ps after the edge at WC and 78.5 ps at BC. The flow's hold
repair stopped at its buffer limit after 37,043 buffers, ``syn/repair_hold.tcl``
added 42,682 and the repair after global routing 27,019.

The flow writes the routed netlist before the final extraction, so the
proof can run although the layout has no final timing. ``make equiv
UNIT=tme_fme BUILD=small`` gave no answer (exit 2) when its budget of 3,000 s
ran out, so tme_fme is not proved equal to its RTL with the blocks as black
boxes. With the stages of tme_fme's own synthesis as hints the job took
2,993 s (4,315 s of CPU time) and 4.8 GB, and 159,688 compare points were
still open at the end. The checker found no relation between the registers.
It suggests the weaker claim in which the registers that no reset sets may
hold any value once the reset ends, which has not been tried on tme_fme.

Macro placement
~~~~~~~~~~~~~~~

The RAM macros have all their signal pins on one side, on M4. Where the
flow's macro placer sets two macros side by side, the pins of one face the
back or the pins of the other about 1 um to 5 um away, and the router cannot
fit their wires. tme_rd, tme_win, tme_mvp, tme_fme and the patch RAM block of
tme_fme therefore have a macro placement of their own
(``syn/macros_UNIT.tcl``), with their settings in their blocks of
``syn/config.mk``. In every one the macros stand in columns with their pin
sides facing the cells. tme_fme places its hardened blocks in the same
script.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Placement
     - Die or core
   * - tme_rd
     - 2 burst address RAMs
     - One column 4 um from the left edge of the core, mirrored
     - core at 45% utilization
   * - tme_win
     - 12 ring RAMs (33.25 um x 84 um) and 8 source RAMs (8.36 um x 33.6 um)
     - Two columns on the west and east edges, the west one mirrored, with a
       6 um channel without rows in front of the pins. Ring slots 0 and 1 and
       the source bank stand on the west, slots 2 to 5 on the east.
     - die 142.6 um x 684.7 um, as tall as the east column
   * - tme_mvp
     - 8 result RAMs and 2 line buffer RAMs (8.36 um x 33.6 um)
     - Two columns of five on the left and right edges, each holding one half
       of the results with a line buffer macro in its middle, the left one
       mirrored, rows stopping 8 um short
     - die 205.2 um square, cells filling 38% of the core
   * - tme_fme_patch_ram
     - 20 RAMs (8.36 um x 33.6 um) in three pieces of six or seven
     - Three pairs of columns spread evenly across the core, one pair for each
       piece, so that a piece's enable and address registers sit beside
       their own macros. The two columns of a pair stand back to back, the
       east one mirrored, with rows 4 um clear of the macros.
     - die 172.8 um x 159.84 um
   * - tme_fme
     - 3 patch RAM blocks, the interpolator block (216.4 um square), the SATD
       block (104.4 um square) and 13 table and result RAMs
     - The patch RAM blocks stand in a column 30 um from the west edge of the
       core, 25 um apart. The interpolator stands 120 um east of them and the
       SATD 30 um east of the interpolator. The table and result RAMs form
       one column pair, as in tme_fme_patch_ram, above the SATD. Rows keep
       4 um clear of every block and macro.
     - die 699.84 um x 583.2 um

Where macros are stacked in a column they keep a gap, 0.48 um in tme_win and
0.96 um in the column pairs of tme_fme and its patch RAM. A macro's lowest pin
is only 0.048 um above its edge, and its wire comes too close to the macro
below when they abut. tme_win and tme_mvp put their pins on the top and bottom
edges only, because the macros cover the sides. tme_fme keeps its pins off
the west edge, which the patch RAM blocks' own pins face, and the patch RAM
block keeps its pins off its bottom edge, so that the gap above a RAM in the
column serves that RAM's top pins alone. In a column pair the unmirrored
column is moved by 8 nm, so that its pins lie between M5 tracks as the
mirrored column's pins do. A pin on a track gets a via whose M4 pad comes
too close to the macro's own M4 blockage 76 nm away.

Notes by unit
~~~~~~~~~~~~~

Hold repair aims past zero in five units (``HOLD_SLACK_MARGIN``), because
their routed wires take some hold slack from short paths that met hold
before routing:

.. list-table:: Hold margins (``syn/config.mk``)
   :header-rows: 1

   * - Unit
     - Margin
     - Paths that need it
   * - tme_bi
     - 10 ps
     - ``block_i`` into the first block's sum registers
   * - tme_mvp
     - 15 ps
     - Short paths between the trackers' registers, and ``line_i`` into the
       line buffer RAM
   * - tme_hv
     - 20 ps
     - Write data of the V ring RAMs, whose clock arrives about 40 ps after
       that of the flops that drive them
   * - tme_win
     - 20 ps
     - Inputs from ``rd_beat_i``
   * - tme_fme
     - 30 ps
     - The loader's patch registers

The hold repair after the clock tree (``syn/repair_hold.tcl``) takes the same
margin, because the flow's own hold repair after it has no buffers left to
spend.

.. list-table:: Hold buffers and run times (``make pnr``, ``make equiv``)
   :header-rows: 1

   * - Unit
     - Hold buffers: flow after the clock tree + ``syn/repair_hold.tcl`` + global route
     - Layout time, peak memory
     - Equivalence check, peak memory
   * - tme_regs
     - 5,600 + 2,833 + 333
     - 57 s, 0.7 GB
     - 0.3 GB
   * - tme_rd
     - 5,542 + 4,383 + 251
     - 62 s, 0.6 GB
     - 0.3 GB
   * - tme_bi (large build)
     - 34,852 + 66,771 + 2,953
     - 4.1 minutes, 3.0 GB
     - 2.6 GB (273 s of CPU time), with the stages of its own synthesis
   * - tme_hv
     - 27,368 + 8,546 + 3,310
     - 4.8 minutes, 3.1 GB
     - 0.7 GB
   * - tme_win
     - 13,058 + 4,867 + 752
     - 3.5 minutes, 2.1 GB
     - 0.4 GB
   * - tme_mvp
     - 17,387 + 18,479 + 1,930
     - 3.0 minutes, 1.7 GB
     - 1.9 GB, with the stages of its own synthesis
   * - tme_fme_interp
     - 5,461 + 1,929 + 679
     - (see tme_fme and its hardened blocks)
     - 3.3 GB (360 s of CPU time), with the stages of its own synthesis
   * - tme_fme_satd
     - 805 + 0 + 389
     - (see tme_fme and its hardened blocks)
     - 0.6 GB, with the stages of its own synthesis

Every layout ran with ``PNR_JOBS=3``, two at a time, on a machine shared with
other work. The layout summary gives the larger of the first two hold buffer
figures as the hold buffers after the clock tree. The repair of
``syn/repair_hold.tcl`` pads the input paths, whose min delay is held from
the earliest register clock, and spends the most buffers in tme_bi.

tme_win's die is tall, and without a limit its clock tree reached the source
RAMs 174 ps and the far ring flops 556 ps after the edge at WC. Hold repair of
the inputs, held from the RAMs, then put up to 30 buffers on a path from
``job_i`` and missed setup by 108.1 ps, so the tree of tme_win is built with a
skew limit of 150 ps (``CTS_ARGS`` in ``syn/config.mk``). It reaches the
registers 313 ps to 483 ps after the edge at WC and 199 ps to 302 ps at BC.
The worst setup path at WC runs from a ring RAM to the refinement window data
(``fme_ref_data_o``), with 103.9 ps to spare under the 80/20 split of the
window data. The routed wires leave three input paths short of hold at BC,
although the repair aims 20 ps past zero: by 10.8 ps from ``rd_beat_i[95]``
into ``beat_q[95]``, by 3.7 ps from ``rd_beat_i[121]`` and by 0.9 ps from
``fme_src_x_i[2]`` (``make pnr UNIT=tme_win BUILD=small``). The miss is
listed as ``layout_tme_win_hold`` in ``dv/known_issues.txt``.

Gate-level tests
----------------

``make gate`` simulates the netlists of the latest ``make synth`` of the
small, large and tile builds, with every register and memory starting
unknown. The reset test holds every input of the block asking for a transfer
during reset and then checks the APB, AXI and record ports and the
interrupt. In reset, PREADY, every VALID
and READY and ``irq_o`` must be low. After reset, RREADY and BREADY must be
high, nothing may be offered while no job is pushed, and the first APB reads
(ID, and an address outside the map with PSLVERR) must be answered in the
first cycles. WLAST, TLAST and PSLVERR must be known throughout. The large
build runs ``top_apb_first_cycle`` rather than the basic sizes, because its
netlist simulates far more slowly. That test resets the block three times,
serves an APB access in the first cycle after each reset and runs a single
picture of two CTUs. The tile build runs the reset test alone.

The run times are wall times on a machine shared with layouts and other
simulations, so they vary with its load by a factor of two either way.

.. list-table:: Gate-level results of the current netlists (``make gate``)
   :header-rows: 1

   * - Test
     - Build
     - Result
     - Run time
   * - ``gate_reset_small``
     - small
     - pass
     - 5 seconds
   * - ``gate_basic_sizes_small`` (``top_basic_sizes`` against the model)
     - small
     - pass
     - 135 seconds
   * - ``gate_reset_large``
     - large
     - pass
     - 21 seconds
   * - ``gate_apb_first_cycle_large`` (``top_apb_first_cycle`` against the model)
     - large
     - pass
     - 122 seconds
   * - ``gate_reset_tile``
     - tile
     - pass
     - 22 seconds

Elaboration warnings
--------------------

The elaboration check (``make elab``) warns that a few array reads can pass
the end of their array, where a group buffer index of 2 bits selects one of 3
entries or a unit index of 3 bits one of 5. Each such index is checked by an
assertion in the tests. The reads of tme_mvp go through copies padded to the
index range, and the bank reads of the H and V rings through arrays padded to
four entries, so they give no warning.

.. list-table:: Elaboration warnings covered by assertions
   :header-rows: 1

   * - Read
     - Index
     - Assertion
   * - ``ctx[load_buffer]``, ``ctx[final_buffer]`` in tme_fme
     - group buffer, 2 bits over 3
     - ``a_buffer_in_range`` of tme_fme
   * - ``buffer_free_q[fill_buffer]``, ``ctx_q[stage_q.buffer]`` in
       tme_fme_issue
     - group buffer, 2 bits over 3
     - ``a_buffers_in_range`` of tme_fme_issue
   * - ``mvp_i[cycle_i.unit]`` in tme_fme_track
     - unit, 3 bits over 5
     - ``a_unit_range`` of tme_fme_track
   * - ``mvp_i[tap_tag_i[slot].cycle.unit]`` in tme_fme_final (large build)
     - unit, 3 bits over 5
     - ``a_tap_unit_range`` of tme_fme
   * - ``visited_q``, ``pending_q``, ``start_i`` and ``prior_i`` at
       ``pass_unit_q`` in tme_seq
     - unit, 3 bits over 5
     - ``a_pass_unit_range`` of tme_seq

Coverage
--------

``make coverage`` runs the tests in Verilator, from the list that
``dv/coverage.sh tests`` gives. Each model, that is each build, top and set of
file lists, is built once beside the tests, and every test runs from it with
its own seed, random start state and coverage file as soon as its model is
built. Every exclusion is listed with its reason in
``dv/coverage_exclude.txt``. The test plan's cover points are covergroups of
the testbench (``dv/tb/tme_tb_cover.sv``), sampled at the ports, and a point
that is not hit fails the run.

.. list-table:: Coverage (``make coverage``)
   :header-rows: 1

   * - Figure
     - Small
     - Large
     - Target
   * - RTL lines
     - 98.7% (4,365 of 4,422)
     - 99.4% (4,728 of 4,757)
     - 90%
   * - RTL branch points
     - 96.9% (9,069 of 9,356)
     - 98.2% (11,358 of 11,565)
     - 90%
   * - Cover points hit
     - 28 of 28
     - 37 of 37
     - all

The list of this revision holds 64 of the 260 lines of ``dv/tests.list``, in
18 of its 43 models, and all 64 pass. The report counts a branch point once
per instance, so the totals hold only the instances of the models in the
list. The lines of tme_tile2 itself are counted in the small build from the
block's unit testbench, which places it over two stub engines
(``tile2_unit_2``), and that test hits all 19 lines and all 4 branch points
of tme_tile2.

On the lines that the tile split changed, the branch points missed are the
clamps of ``tme_hv_addr`` (lines 51, 52, 61 and 62, in both builds), one
branch of ``tme_win_strips`` in the small build (line 200) and the slot check
of ``tme_win_ring``, which only simulation runs. Three more points of
``tme_win_strips`` (line 182 and the lines at 204 and 205) are hit in the
large build alone, because the small-build tests that reach them are not in
the list. The clamp of a refinement patch at column 8191 (``tme_fme_load``)
is reached by ``top_tile_right_edge`` in both builds.

The list leaves out the other tests of ``dv/tests.list``, each with its
reason in ``dv/coverage.sh``. They still run in ``make test``. The
integer-only accuracy runs and the CTU period runs are listed known issues,
which write no coverage data, and the refinement accuracy runs would draw
other pictures in Verilator from the same seed. The other tests left out,
among them the throughput and read latency runs, hit no RTL line, branch
point or cover point that the rest of the list misses.

``dv/coverage_redundant.py`` chooses the list from a finished coverage run of
the full list. For each model it gives the CPU time of its build and its
tests and the RTL lines, branch points and cover points that no other model
hits. A point is named by its place in the source, whatever instance hit it,
so a statement of tme_hv that both a unit test and a top-level test reach is
one point. The script then leaves out whole models, the costliest first, and
then single tests of the models kept, the longest first, as long as the rest
still hit every point that the run hit. A single test must also leave every
branch point of its model's instances hit, so that the report loses no hit
of a model that stays. Last, the script runs the report on the tests that
remain, from the run's own coverage files, which gives the figures that the
shorter list will have.

Because the choice is made on one run, a change of the RTL can leave a new
point to a test that is out of the list. After such a change the tests left
out for adding nothing should be run again and the script run on the result.

Proofs
------

``make formal`` runs the eleven proofs below, 23 tasks in all, each with a wall
limit of 900 s, and every task passes. The
proofs of the job queue, the output stage, the ring slots and the sequencer
keep their properties in checker modules. The prover reads each checker around
a wrapper of its unit, and the tests bind the same checker into the RTL, where
what the proof assumes of neighbouring units is also asserted.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1

   * - Proof
     - What is proved
     - Engine and depth
   * - ``tme_fifo``
     - The token FIFO at depths 1 to 4 loses, duplicates and reorders nothing
     - pdr, unbounded
   * - ``tme_skid``
     - The skid buffer of the record port keeps every beat in order and holds
       its output while it is stalled
     - pdr, unbounded
   * - ``tme_top_fork``
     - The lane fork and join modules (``tme_fork``, ``tme_join``) with the
       token FIFO of one stage, at one and two lanes, hand every token to
       every enabled lane once and join only when all enabled lanes are done
     - pdr, unbounded
   * - ``tme_queue``
     - The job queue at depths 1 to 4 keeps push order, loses and duplicates
       no job, and a push into a full queue changes nothing
     - pdr, unbounded
   * - ``tme_push``
     - A PUSH with fewer than four jobs queued is taken and answered OKAY, and
       with four it gets PSLVERR, takes nothing and sets the overflow bit
     - pdr, unbounded
   * - ``tme_field``
     - The motion-field writer issues one burst per requested row at its
       address and length, with WLAST on the last beat, one W burst per
       accepted AW, and no new burst after a stop (both builds)
     - pdr, unbounded
   * - ``tme_rd``
     - The read engine keeps its limit of bursts in flight and hands back
       each stream's data in order
     - bmc, 14 and 12 cycles
   * - ``tme_record``
     - The output stage sends one record of the full length per token, in
       token order, none after an abort that was not yet offered, and
       releases a CTU within 16 + RecordBeats + 8 ready cycles of its token
       and mark
     - bmc, 48 cycles
   * - ``tme_ring``
     - A lane's ring keeps every slot of a CTU's refinement and search window
       valid, landed and mirrored in the H ring until the CTU is released,
       with no row write in flight into it, for the whole-picture tile and
       every tile inside the picture
     - bmc, 12 and 11 cycles
   * - ``tme_seq_progress`` (``first``)
     - A search lane's sequencer offers a CTU's done within budget + 5 x 4 +
       8 + 40 cycles (budgets up to 16, ranges up to 4, array and end request
       always ready)
     - bmc, 92 cycles
   * - ``tme_seq_progress`` (``visit``)
     - The same bound for budgets up to 128, at which a lane evaluates
       candidates before it stops, with reset, the job start and the take in
       fixed cycles
     - bmc, 208 cycles
   * - ``tme_fme_progress``
     - The small build's refinement lane offers a copy-only CTU to the output
       stage exactly 173 cycles after taking it, with every read granted at
       once, tme_bi ready and the tables and RAM data left free
     - bmc, 180 cycles

The bounded proofs are bounded because pdr did not close them within about
ten minutes. The sequencer's proof is weaker than the cycle accounting allows,
so the top-level tests ``formal_seq_small`` and ``formal_seq_large`` check the
accounting bound, budget + 5 x (32 + P) + 64 + 16 cycles, in simulation. A
refining CTU is offered 9,365 cycles after its take in the small build, far
beyond the 150 cycles that bmc reached, so ``formal_fme_small``,
``formal_fme_large`` and ``formal_fme_two_refs_large`` bind the same check
into every lane in simulation, where every CTU was offered exactly at its
bound.

Mutants
-------

``make mutants`` applies the 60 mutants of the mutant table (Mutants, in
``dv/mutants/``), each to a copy of the RTL. 46 were drawn with ``shuf``
across every unit, half of them in control logic, and 14 are the regression
mutants of the abort at a job's end, the record events and the STEP reads
that the table describes. 57 are killed by their test, one is proved
equivalent and two are waived with their reasons in the table, and none
survives. ``dv/mutants/ci_units.txt`` names every unit and six of the 14
regression mutants, so ``make mutants MUTANTS=ci`` in CI runs 52 of them
(49 killed, 1 equivalent, 2 waived). The other eight run the large-build and
tme_tile2 tests, or run to the testbench's cycle watchdog, at 32 s to 121 s of
CPU time each.

Eight of the rows (M42 to M49) cover the tile split, six from the lines it
added to the units and two from tme_tile2, and all eight are killed by the
units' tile tests and ``tile2_apb``. M43's line belongs to a check of tme_hv
rather than to the design, so its kill comes from that check's own assertion
(the table gives the details).

A mutant starts as soon as the clean run of its own test has passed, so the
clean run of ``tile2_apb``, the longest of them, holds back only its own two
rows. A run that reaches the 300 s wall-clock limit counts as a failure of
the lane, so the output and bi-prediction testbenches bound every CTU at four
times its mean cycles, worked out from the job's own settings. A mutant that
stalls a CTU then fails in cycles rather than at the testbench's own time
limit (M30 at cycle 4,440 and M37 at cycle 4,897).

CI run time
-----------

``.ci/run`` runs its targets in three lanes side by side, so that the cores
one target leaves idle in its tail serve the others. Coverage, whose model
builds take longest, has a lane of its own. Lint, elaboration and the tests
share the second, and the proofs and the mutants the third. Coverage runs at a
lower priority, because its tests have two hours each, while a test of ``make
test`` fails after 1,800 s and a proof after 900 s of wall time. It therefore
gets the cores mostly after the tests have ended and is the last lane to
finish. Each target prints its own log with its wall and CPU time, and the
README gives the time of the latest full run. The requirements aim at half
an hour for CI.

The coverage list holds only the models and tests that add a point (see
Coverage). It runs in its own order, the small build's top-level tests
first, then the large build's, then the unit tests, whose models are built
last, so that no slot waits for the large model while the small one is ready.
``.ci/run`` updates the package index only when a package is missing.

Every test runs on one simulator thread, the long runs marked ``+long`` too,
which start first (Team tools, Simulation). Of the long runs, the five tile
measurements start first. Their pictures are 7680 wide, twice the width of
the other long runs, and the two latency figures are the longest runs of the
list. The reference model's C sources are built once per run rather than
once per test. Lint checks the builds side by side and the RAM wrappers once,
and checks the tile build within tme_tile2, which places its top twice with
no parameters, so the wall time of ``make lint`` is that of the tme_tile2
check alone.

Each tile measurement runs both tiles in one line of ``dv/tests.list``. A
line per tile would add about 70 s of CPU time for the compile and the
picture. The reference-read figure keeps its own run on a picture of
1536x384, because the throughput pictures have two CTU rows, so that no
CTU's window lies inside the picture vertically and they have no interior
CTU to count.

A coverage build spends most of its time in the C++ compiler, on a few
functions of 50,000 to 61,000 lines. We split them at 2,000 statements and
compile the hot code at -O1, which builds the refinement unit's model in 126 s
instead of 198 s at Verilator's default (``make coverage``), with a test as
fast and the same coverage file. Every C++ file of a model loads its
precompiled header, which is 130 MB in the large build and takes about a
second to load, so the models are written in files of 60,000 statements.
Verilator's run-time library is the same for every model, so the first model
that needs an object of it compiles it and the others copy it, which saves
about 30 s of CPU time per model. The tme_bi testbench is the slowest, because
Verilator inlines the testbench's functions into its one timed process, which
becomes 144,000 lines long.

A busy test runs about as fast in Verilator as in the simulator, but an idle
cycle costs far more, because Verilator evaluates the whole model on every
cycle. The record sink of the testbench therefore starts a stall only after an
accepted beat, so that a sink ready one cycle in ten does not hold the block
idle for most of the run. ``top_stream_backpressure`` takes 44,767 cycles and
3 s of CPU time in Verilator in the small build, and 177,732 cycles and 44 s
of CPU time in ``make test`` in the large build.
