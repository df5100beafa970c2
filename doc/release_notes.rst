Tealby-ME release 1.0
=====================

Release 1.0 hands over Tealby-ME, the HEVC motion-estimation block for 64x64
CTUs. It contains both builds from one RTL, the C reference
model, the testbench and tests, the proofs, the mutant table, the synthesis
and layout settings, and the register header for software.

Builds
------

.. list-table::
   :header-rows: 1

   * - Property
     - Large
     - Small
   * - Picture rate
     - 3840x2160 at 60 frames/s
     - 1920x1080 at 60 frames/s
   * - Sample depth
     - 8 or 10 bits per job
     - 8 bits
   * - References
     - 2 (L0, L1)
     - 1 (L0)
   * - Search range, integer samples
     - [-128,128) x [-64,64)
     - [-64,64) x [-64,64)
   * - AMP and bi-prediction
     - yes
     - no
   * - Clock
     - 384 MHz
     - 384 MHz

Contents
--------

Every feature below is built and run at the top level, and checked bit-exact
against the reference model:

* APB4 registers with the 4-entry job queue, job validation with reason codes,
  the lambda table and microcode store, status, interrupts, the tagged abort
  and the job statistics.
* The AXI4 read engine with its four streams and 64 bursts in flight, with
  read errors marking the affected CTUs while the job continues.
* The H and V reference rings with edge padding, the transposing reference
  array and the absolute-difference array with its PU SAD tree.
* The microcoded hexagon search with its cycle budget, predictors, line buffer
  and per-PU trackers.
* Quarter-sample refinement with the HEVC 8-tap filter, decided by the
  Hadamard SATD (the default) or by the SAD, plus the rate term.
* Bi-prediction of every 2Nx2N PU in the large build, bit-exact with a decoder
  at 8 and 10 bits.
* One record per CTU on AXI4-Stream, and the motion field written back over
  AXI4.

Measured
--------

The figures below are those that the README gives. *Tealby-ME implementation
results* gives the figures of each unit and the detail of every run.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
     - Target
     - Measured by
   * - Cycles per CTU, one reference, with refinement
     - 2,916
     - 9,472
     - 3,100 / 12,500
     - ``make test`` (``top_refine_throughput``)
   * - Cycles per CTU, two 10-bit references with bi-prediction, read latency 64
     - 3,034
     - (no bi-prediction)
     - 3,137
     - ``make test`` (``top_measure_latency_bi_large``)
   * - Reference reads per interior CTU and reference
     - 1.00 strips
     - 1.00 strips
     - at most 1.15
     - ``make test`` (``top_measure_reference_reads``)
   * - 16x16 PUs with the true MV under noise, SATD deciding
     - 94.5% (missed)
     - 98.4%
     - at least 95%
     - ``make test`` (``top_refine_accuracy``)
   * - Worst setup slack at 384 MHz before layout repair
     - -3.2 ps
     - +141.6 ps
     - at least 0
     - ``make synth-large``, ``make synth-small``
   * - Units laid out clean and proven equal to RTL
     - 1 of 10 (tme_bi)
     - 7 of 9
     - every unit
     - ``make pnr``, ``make equiv``
   * - Gate-level tests from unknown state
     - 2 of 2 pass
     - 2 of 2 pass
     - reset and one top-level test
     - ``make gate``
   * - RTL lines / branch points covered
     - 99.3% / 98.1%
     - 98.7% / 96.6%
     - 90% / 90%
     - ``make coverage``

Every task of the eleven proofs passes (``make formal``). Of the 38 mutants,
35 are killed by their test, one is proved equivalent and two are waived
(``make mutants``). CI (``.ci/run``) passes every target in 27 minutes on an
idle machine of eight cores.

Open issues
-----------

The README's known issues list every open issue, and the tests that show them
are listed failures of ``make test``. In short:

* The large build's accuracy run with SATD deciding finds 94.5% on its
  picture, short of 95%. Its second seed and the model over 100 pictures find
  98.4%.
* The integer-only accuracy runs can only hit PUs whose true MV is integer.
* Layout is not complete. The routed netlist of tme_mvp is not proven equal to
  its RTL, tme_fme has no clean layout, and the large build is laid out for
  tme_bi only.
* The large build misses 384 MHz by 3.2 ps before layout repair, at one SATD
  transform register of tme_fme.
* CI takes 27 minutes, against our own aim of about 20.
* The large build's refinement patch banks fill three quarters of their
  macros' depth.
* Some proofs are bounded, and the progress of refining CTUs is checked in
  simulation only.
* The elaboration check warns of array reads that can pass the end of their
  array, each covered by an assertion in the tests.

Note that a release must pass layout and equivalence for every unit, and
these figures do not yet meet that.
