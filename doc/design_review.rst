Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases through
it and reported the faults they could show. A second review of the plan later
added four cases. Every finding below held for the plan, and each has its fix
in the design or the specification and a test or run that covers it. The
"Status" column says what has been run. A test marked planned does not exist
yet, and a test marked failing is in the known-issues list of the README.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - 1
     - Refinement of CTU m needs 4 columns in the strip fetched for CTU m+1.
       With two 10-bit references and 100 cycles of read latency the fetch
       takes about 3,000 cycles and the search of m ends after 1,620, so
       refinement would read the old slot contents.
     - high
     - A landed bit per ring slot and lane. Refinement starts a CTU only when
       every strip of its window has landed. Strips outside the picture count
       as landed.
     - ``top_slow_memory_edge`` (slow memory, best MV at the range edge) for
       the search window, and ``top_refine_slow_memory_edge`` in both builds
       with refinement reading the extra columns, bit-exact against the
       model. Passing.
   * - 2
     - In a 128x128 picture CTU 2 (row 1) would start its search before CTU 0's
       line-buffer entries are written, and from 129 to 256 wide the outcome
       would depend on sink back-pressure.
     - high
     - The search of (cx, cy) waits for the line-buffer writes of (cx, cy-1)
       and (cx+1, cy-1). Valid bits are cleared at job start.
     - ``top_narrow_backpressure`` in both builds (64, 128, 192 and 256 wide,
       random sink back-pressure, bit-exact against the model), and the
       line-buffer wait in ``mvp_small`` and ``mvp_large``. Passing.
   * - 3
     - A source error on CTU k left garbage integer results that seeded CTU
       k+1's left predictor, and a strip error returning after the CTU left
       the fetch stage was never marked.
     - high
     - Error bits per ring slot, ORed into the CTU's mark. Marked CTUs export
       their results as unavailable to every predictor.
     - ``top_read_error_window``, ``top_read_error_late`` and
       ``top_read_error_source`` in both builds, against the model. Passing.
   * - 4
     - At 3840x2160 the bottom CTU row covers block rows 132 to 135 but the
       field has 135 rows, so 3,840 bytes past the buffer were overwritten
       every frame (1280x720 wrote three rows too many).
     - high
     - The field is ceil(W/16) x ceil(H/16) entries, and only block rows and
       columns holding picture samples are read or written.
     - ``top_field_guard_2160`` and ``top_field_guard_720`` in both builds,
       with guard bytes after the field checked unchanged. Passing.
   * - 5
     - With one PU at a time and a 10 to 14 cycle pipeline, refinement takes
       1,968 + 127 x L, about 3,300 cycles, above the 3,137-cycle period.
     - high
     - Two PU groups interleaved, and a cycle-exact schedule in the
       specification.
     - ``top_refine_throughput_large`` measures 2,895 cycles per CTU, and
       refinement of each CTU takes the 2,843 cycles that the unit test
       (``fme_large``) measures with free reads. Passing.
   * - 6
     - An 8x8 position fills 64 of 256 SATD lanes, so the 64 8x8 PUs take
       1,088 cycles instead of 272.
     - high
     - Four independent 8x8 block slots per cycle (sixteen 4x4), each with its
       own PU and phase.
     - ``fme_large`` and ``fme_small`` measure 2,843 and 9,365 cycles per CTU
       with every read granted, the same for every CTU. Passing.
   * - 7
     - A temporal start at x = -140 with offsets 0 and 1 clamps both to -128,
       so odd x near the edge was never visited. Clamping before the offset
       puts 127 + 1 out of range.
     - medium
     - The offset is added first, then the point is clamped to the nearest
       in-range point of the same parity in each axis.
     - ``seq_small`` and ``seq_large`` (random programs against an independent
       lattice model) and ``top_range_edge_predictors`` in both builds
       (four-offset program with predictors beyond each edge). Passing.
   * - 8
     - A 128-byte row at 10 bits can cross 4 KB: base 0x8000_0040 and stride
       7,680 put strip 31's row 0 at 0x8000_0FC0 to 0x8000_103F.
     - medium
     - tme_rd splits such a row into two bursts reserved and issued together.
     - AXI assertions on 4 KB crossing in the testbench and in tme_rd,
       ``rd_split_small`` and ``rd_split_large`` with the case's base and
       stride, and ``top_axi_4k_rows`` in both builds (10-bit rows in the
       large build). Passing.
   * - 9
     - Strip rows are 128-byte bursts at 10 bits, so 16 outstanding reads hold
       2 KB, and two-reference 4K60 would hold only up to about 100 cycles of
       read latency.
     - medium
     - The read engine allows 64 row bursts in flight, which restores the
       requirements' 8 KB (and 4 KB in the small build). See also case B2.
     - ``rd_limit_small`` and ``rd_limit_large`` check the 64 bursts in
       flight, and ``top_measure_latency_large`` runs two 10-bit references
       with refinement at 64 and 200 cycles of read latency against the
       3,137-cycle period (2,912 and 2,915 cycles per CTU). Passing.
   * - 10
     - A quarter has one start point per step but four independently moving
       16x16 PUs, so a rate-2 first step caps accuracy near 82%.
     - medium
     - The accuracy program's first step is rate 1 over +/-48, and the budget
       field is 20 bits wide.
     - ``top_refine_accuracy`` and ``top_refine_accuracy_large`` (SATD
       deciding) and their ``_sad`` twins print every miss. See C2 for their
       figures. The same program without refinement
       (``top_measure_accuracy``) cannot reach quarter-sample MVs and is a
       listed failure.
   * - B1
     - In the large build a strip error seen only by refinement's extra
       columns would mark CTU m either before or after CTU m+1 picked its left
       predictor, depending on memory timing, so a valid CTU's results could
       not be predicted.
     - high
     - A CTU's mark is settled from every strip of its refinement window, used
       whether or not refinement is enabled, before the next CTU picks its
       predictors. tme_win issues marks in raster order and the next token
       only after.
     - ``top_read_error_window`` puts the error in one strip, which lies only
       in the refinement window of two of the CTUs it marks. Passing in both
       builds, bit-exact with the model.
   * - B2
     - 16 outstanding 128-byte row bursts hold 2 KB, so at 200 cycles of
       latency two 10-bit references need about 5,860 cycles per CTU against
       3,137.
     - high
     - 64 row bursts in flight in both builds, with landing space reserved for
       all of them, which keeps the requirements' bytes in flight.
     - ``rd_limit_small``, ``rd_limit_large`` and
       ``top_measure_latency_large`` (see finding 9). Passing.
   * - B3
     - After a reset of the block alone in mid-traffic, read data still held
       by the interconnect was taken as the next job's samples, and a cut-off
       write burst took its missing beats from the next job.
     - medium
     - The specification allows a reset in mid-traffic only together with the
       AXI path and the stream sink, and otherwise only after abort-done with
       the queue empty.
     - ``top_reset_mid_traffic`` (reset with the memory model and sink, then a
       new job) and ``top_abort_then_reset`` (abort, abort-done, reset of the
       block alone, new job) in both builds. Passing.
   * - B4
     - An abort meant for job A that arrived just after A ended stopped the
       queued job B, and an abort with nothing running gave no abort-done.
     - medium
     - ABORT carries the job tag and acts only on a running job with that tag.
       Every accepted ABORT write raises abort-done, with a bit that says
       whether a job was stopped.
     - ``regs_small`` and ``regs_large`` (tag rule, abort meeting the job end,
       abort with nothing running), ``top_abort`` and ``top_abort_job_end`` in
       both builds, which aim the ABORT at every edge from before to after the
       job's last record beat and last write response, and
       ``tile2_abort_job_end``. ``top_abort_ends_apart`` and
       ``top_abort_ends_apart_ctus`` in both builds and
       ``tile2_abort_ends_apart`` take the last beat and the last write
       response up to four edges apart (16 in jobs of several CTUs) and aim
       the ABORT from before the earlier to after the later. Passing.

Review of bi-prediction and the refinement metric
-------------------------------------------------

Bi-prediction, the choice of refinement's deciding metric and the job
statistics changed the architecture, so the plan for them was worked through
the same way before their RTL was written. The findings below held for that
plan.

.. list-table:: Findings of the bi-prediction and metric review
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - C1
     - The plan paired the two lanes' final predictions on the assumption
       that refinement runs in lockstep. Each lane starts a CTU only when its
       own strips have landed, so with the L1 strips behind a slower read
       (latency per ID, or a reordered burst) lane 1 starts later and tme_bi
       would average L0 blocks of one PU with L1 blocks of another.
     - high
     - tme_bi takes a beat only when both lanes offer one, and each lane holds
       its stream until it is taken. No CTU-sized buffer is needed, because a
       lane that arrives first only waits.
     - ``bi_large`` and ``bi_large_2`` (lanes offering beats at different
       times and with gaps) and ``top_bi_random_large`` and
       ``top_bi_random_large_2`` with the DRAM model's reordering, bit-exact
       against the model. Passing.
   * - C2
     - With the Hadamard SATD deciding, a single impulse pixel spreads over
       the 64 coefficients of its block, and over 16 pictures of the accuracy
       content an SATD decision found 73.5% of the true MVs against the target
       of 95%.
     - high
     - A job field clamps the residual ahead of the transform (clip level in
       8-bit units), and a second job field selects SAD as the deciding metric.
       SATD stays the default.
     - ``top_refine_accuracy`` and ``top_refine_accuracy_large`` (SATD with
       clip 24) beside ``top_refine_accuracy_sad`` and
       ``top_refine_accuracy_sad_large``, each printing its misses. SATD with
       the clip passes in the small build (98.4%) and misses in the large one
       (94.5%, a listed failure). Clip levels of 12, 16 and 32 gave 90.6%,
       94.5% and 94.5% there. SAD deciding passes in both (96.9% and 98.4%).
   * - C3
     - A 128-bit record entry cannot hold two MVs of 16-bit components with a
       24-bit SAD, SATD and cost, its flags and a PU index (145 bits).
     - medium
     - The bi-prediction entry has its own layout with 12-bit MV components,
       which hold every MV that the build's range allows, and fields sized to
       the largest SAD, SATD and cost of a 64x64 PU.
     - ``top_bi_random_large`` and ``top_bi_random_large_2`` check every
       field against the model, and the invariant checker recomputes the cost
       from the record alone. Passing.
   * - C4
     - A strip error on one lane only would leave a CTU with a valid L0 result
       and no L1 result, and a bi entry built from one of them.
     - medium
     - A read error marks the whole CTU, and the bi entry of a marked CTU
       carries no result.
     - ``top_bi_read_error_large`` against the model. Passing.
   * - C5
     - The final-prediction pass adds 64 beats per CTU to refinement, and with
       two 10-bit references the large build was at 2,897 cycles per CTU
       against the 3,137-cycle period.
     - medium
     - The pass uses all four SATD slots and only runs for bi-prediction jobs.
     - ``top_measure_latency_large`` with two 10-bit references, refinement
       and bi-prediction at 64 and 200 cycles of read latency
       (``top_measure_latency_bi_large``, 3,026 and 3,031 cycles per CTU).
       Passing.
   * - C6
     - A read error response and a write error response can arrive in the
       same cycle, and the first-error registers would then depend on the
       RTL's arbitration.
     - low
     - The specification gives the read priority (Where requests meet).
     - ``regs_small`` and ``regs_large``, and ``rd_*`` for the address of
       each stream. Passing.

Review of the refinement-read rework
------------------------------------

The refinement reads of tme_win were rebuilt so that each loader presents its
next read a cycle ahead, the slot and bank lookup is registered, and a granted
read selects two strip words and shifts them instead of choosing every sample
from every slot, bank and column. The source reads got the same scheme. A
reviewer who had no part in the rework worked the plan in the unit interfaces
through concrete cases: loaders meeting on one bank of a shared strip, a slot
that lands between the lookup and the read, both picture edges within one read,
back-to-back reads, rows above and below the ring, abort and reset. No case
corrupted data or hung. The three findings below were shown on the documents.

.. list-table:: Findings of the refinement-read review
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - R1
     - Large build with AMP, a 16x16 CU at (0, 48) of Q2 whose 2NxnD split
       wins. Its 16x4 PU at y = 60 asks for source rows 60 to 67, and the
       documents left rows past 63 unspecified, so a reader could seem to
       reach the other source buffer while the next CTU lands there.
     - low
     - None in the RTL. The source row is 6 bits wide, so rows 64 to 67 read
       rows 0 to 3 of the same buffer, and those samples only fill masked
       4x4 blocks. The unit interfaces now say so.
     - ``top_refine_random_jobs_large`` and ``fme_large`` (AMP on, bit-exact
       against the model). Passing.
   * - R2
     - The bank phase of the loaders was written with the large build's
       counts. Read literally, the small build's single loader would own its
       one ring bank only at phases 0 and 4, which cannot give a region its
       16 rows in 16 cycles.
     - low
     - The unit interfaces say that the small build's loader owns both of its
       banks in every cycle.
     - ``tme_win_lane`` asserts that every loader read is granted in its own
       cycle, in every small-build test with refinement. Passing.
   * - R3
     - The architecture's refinement budget of 1,968 cycles per CTU matches
       neither 28,672 samples x 17 positions at 256 per cycle (1,904) nor the
       480 regions of 8x8 that the loaders issue (2,040).
     - low
     - None. The measured figures stand in the README (refinement cycles per
       CTU from ``fme_large`` and ``top_refine_throughput_large``).
     - ``top_refine_throughput_large``. Passing.

The rework also changed one rule. A reference read is refused when a loader of
a lower slot, with both of its strips landed, asks for the same bank of a
strip that the two share, even if that loader is refused itself. This takes
the chain out of the grant, so the grant is an AND of registers. The bank
phase keeps the loaders apart, so in the block every read is granted at once,
which ``tme_win_lane`` asserts. ``winread_large`` makes the loaders meet on
purpose and checks the refusals against its model.

Review of the loader's read requests
------------------------------------

The loaders used to pick the read they present for the next cycle with this
cycle's grants, because a grant can end a region, so tme_fme had a path from
its grant inputs to its next-read outputs. A loader now presents the reads that
follow if every read of the cycle is granted, skips a cycle after a refusal,
and tme_win may grant a presented read that is never made. A reviewer who had
no part in the change worked the unit interfaces through refusals in the last
cycle of a region (reference granted and source refused, and the reverse),
refusals before the last region of a group or CTU, one bank and four banks,
unmade reads meeting other slots, a stop in the cycle of a refusal, and slot
readiness changing between presentation and read. No case corrupted data or
hung, and no cycle of the block moves, because no read of the block is
refused. The findings below were shown on the documents.

.. list-table:: Findings of the read-request review
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - R4
     - The note said a refusal costs one cycle. In the large build a loader
       owns a ring bank every fourth cycle and a source bank every eighth, so
       a source row refused in the second cycle of a region and the rows of the
       skipped cycle are read 4 to 8 cycles later, and the region takes 19
       cycles instead of 16.
     - medium
     - The unit interfaces give the rule instead of a figure: a lost row is
       read the next time the loader owns its bank.
     - ``fme_large_stall`` and ``fme_small_stall`` refuse grants at random and
       check every result against the model. Passing.
   * - R5
     - tme_win said a refused read must be presented again, while the loader
       presents reads of the banks it owns next and presents the refused row
       again only when its bank comes round. A grant model built on the first
       rule would flag a correct loader.
     - medium
     - A refused read is presented again later, possibly after other reads.
     - The grant model of ``winread_large`` and the checks of ``fme_*_stall``
       accept other rows first. Passing.
   * - R6
     - After a refusal the read presented for the skipped cycle can be refused
       too. It was not said whether that counts as a refusal, so a loader could
       skip a second cycle, and the unit test's check had two readings.
     - medium
     - A refusal is a low grant of a read that was made. The grant of a read
       that was presented and not made is ignored.
     - ``fme_small_stall`` and ``fme_large_stall`` assert that a presented read
       goes unmade only after a refusal or a stop. Passing.
   * - R7
     - Nothing said that the source buffer must hold from presentation to read.
       If the buffer were taken at presentation, the first read of a new CTU
       would read the other buffer.
     - medium
     - No change to the design. tme_win takes the buffer in the cycle of the
       read, which the unit interfaces now say.
     - ``top_basic_sizes`` and the refinement tests run CTUs in both buffers
       against the model. Passing.
   * - R8
     - tme_win's text still described the claim of a lower slot and the landed
       check in the cycle of the read.
     - low
     - The text speaks of the presented read, as the port table does.
     - None needed.

Review of the tile split
------------------------

Before the RTL of the tile split for 8K30 was written, one reviewer who had no
part in the plan read the requirements and the whole plan with its tile-split
section. The findings below held for that plan. The tests named here run in
make test, in the small and large builds (the large build's names end in
``_large``), the tile build and tme_tile2.

.. list-table:: Findings of the tile-split review
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - T1
     - The outer strip of refinement at a tile edge inside the picture is
       never fetched. In the left tile (columns 0 to 59), refinement of CTU
       (0, 59) at MV x = +127.75 filters up to x = 3970 in strip 62, which
       only CTU (0, 60) of the other tile would fetch. The tile scan moves on
       to (1, 0), so refinement never starts and the engine hangs. The right
       tile's first CTU needs strip 57 in the same way.
     - high
     - The first CTU of a tile row fetches strips c-3 to c+2 and the last
       also fetches c+3, each only inside the picture (large build, the small
       build's strips follow from its range). Only strips outside the picture
       count as landed at once. The specification gives the rule under Reads.
     - ``top_tile_edges`` and ``top_tile_edges_large`` (tiles at the left,
       middle and right of a picture, best MVs at the left and right range
       edges next to the tile edge), ``top_tile_one_column_large`` and
       ``top_tile_wide_large`` (both tiles of a 7680-wide picture of reduced
       height), bit-exact against the model with the drain-bound check on,
       and ``tile2_split``. Pass.
   * - T2
     - The rings hold a row change at a picture edge but not at a tile edge.
       In the left tile, refinement of (r, 59) holds strips 56 to 62 while
       (r+1, 0) lands strips 0 to 2 and then 3, 11 full-precision slots
       against 8, and the H ring needs 8 against 6. Reusing slots by the
       plan's sizing would overwrite strips that refinement still reads and
       silently corrupt costs.
     - medium
     - A fetch never writes a slot that a reader still holds. The tile build
       has 11 full-precision and 8 H strips per lane and changes tile rows
       without waiting. The large and small builds wait for free slots at a
       tile-row change, which costs time only.
     - ``top_tile_ring_wait_large`` (large build, waiting at every tile-row
       change, at rising read latency), and ``tile2_split`` and
       ``tile2_frames`` in the tile build, bit-exact against the model, with
       the assertion in tme_win and tme_hv that no slot is written while a
       reader holds it. Pass.
   * - T3
     - A tile reads 63 strips per lane per CTU row against 60 for a 4K row,
       about 62,560 bytes per CTU with two 10-bit references, and the right
       tile's first CTU fetches 6 strips. A throughput run on the left tile
       with one reference shows neither.
     - medium
     - Throughput is measured on both tiles of a 7680-wide picture, also with
       two 10-bit references, refinement and bi-prediction at read latencies
       of 64 and 200, and the worse tile is reported with the tile build's
       read-latency tolerance. No target changes.
     - ``tile2_measure_throughput``, ``tile2_measure_refine``,
       ``tile2_measure_latency_64``, ``tile2_measure_latency_200`` and
       ``tile2_measure_reads`` in the tile build, and
       ``tile2_measure_refine_large``. Pass, with the right tile at 3,131
       cycles per CTU at latency 200.
   * - T4
     - The motion field when the split moves. Frame t splits at 60/60 and
       frame t+1 at 64/56. Engine 0's job for t+1 reads the field blocks of
       columns 60 to 63, which engine 1 may not have written yet, because
       neither engine waits for the other. Temporal predictors then depend on
       timing.
     - medium
     - The specification requires a job's field-in to have been written by
       jobs with the same tile, and software to wait for both engines' job
       done before it pushes a job of a moved split (see Tiles).
     - ``tile2_frames`` (consecutive frames with the same split) and
       ``tile2_move_split`` (the split moves after both engines report job
       done), against the model. Pass.
   * - T5
     - Found while the window unit was built, not by the review: the plan's
       count for the tile build, 7 + 6 + 1 = 11 full-precision slots, adds to
       14. It holds only for a tile with one edge on the picture's edge, where
       the strips beyond that edge take no slot (either tile of a split in
       two). A middle tile of a split in three needs 14 full-precision and 10
       H slots at a tile-row change.
     - low
     - The tile build keeps 11 and 8 slots, which is enough for tme_tile2.
       A tile with both edges inside the picture waits at its row changes in
       every build, which costs time only. The specification says so under
       Reads.
     - ``winread_tile_*`` and ``winhv_tile_*`` (the window testbench expects
       a wait exactly where its own slot count says the ring cannot hold both
       rows), and ``top_tile_edges_large`` (a middle tile). Pass.

The rest of the tile specification has its own tests, which pass:
``top_tile_predictors_large`` (predictors that would cross the tile edge),
``top_tile_rows68_large`` (a narrow picture of 68 CTU rows),
``top_tile_reject_large`` (each reject reason of the tile fields and a
picture wider than 4096 with and without a tile), ``top_tile_errors_large``
(read errors and an abort in a tiled job), ``tile2_error_abort`` (an abort
or read error in one engine while the other runs on) and ``tile2_apb`` (both
windows, the first cycle after reset, and the interrupt).
