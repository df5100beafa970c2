Tealby-ME unit interfaces
=========================

This note fixes the signals between units so that each unit can be written and
tested on its own. Port names follow the house rules: ``_i`` and ``_o``
suffixes, ``clk_i`` and the active-low asynchronous ``rst_ni`` on every
sequential unit, and ``Cfg`` (``tme_cfg_t``) as the first parameter. Types are
in ``tme_pkg``. What the block does at its own ports is in the interface
specification, which takes precedence over this note.

Pipeline and tokens
-------------------

A CTU passes through fetch (tme_rd, tme_win), search (tme_hv, tme_sad,
tme_seq, tme_mvp, one instance of each per lane), refinement (tme_fme, one per
lane) and output (tme_out). In the large build, bi-prediction (tme_bi) sits
between refinement and output. tme_top connects the stages with small FIFOs
of tokens (``tme_fifo``):

* fetch to search: ``fetch_info_t``, pushed by tme_win when the source, QP,
  motion-field entries and every strip of the CTU's search window have landed.
  In the large build both lanes' tme_seq take the same token, and it is popped
  when both have taken it.
* search to refinement: ``ctu_token_t`` plus one ``search_info_t`` per lane,
  pushed when every enabled lane has finished the CTU. Every enabled lane's
  tme_fme takes it, and it is popped when all have. tme_out takes the CTU when
  every enabled tme_fme offers it and, in a bi-prediction job, tme_bi offers its
  done token for it.
* marks: tme_win issues one ``mark_t`` per CTU in raster order, as a valid
  pulse with no back-pressure, once every strip of the CTU's refinement window
  has landed. tme_mvp of each lane and tme_out capture it.

Every unit also sees the running job: ``job_i`` (``job_t``, stable while the job
runs), ``job_start_i`` (one-cycle pulse when a job starts) and ``abort_i``
(one-cycle pulse that starts an abort drain).

``job_t`` holds the picture's counts (``ctu_cols``, ``ctu_rows``,
``block_cols``, ``block_rows``) and the tile. ``tile_first_col`` and
``tile_col_count`` are JOB_TILE as written, and tme_regs resolves them into
``tile_cols``, ``tile_last_col`` and ``tile_ctus`` (tile columns times CTU
rows) before the job starts, so a unit never needs to treat a count of 0.
CTU positions in tokens, marks, array commands and H/V beats are picture
positions of 7 bits each (``CtuColBits``, ``CtuRowBits``). Arrays indexed by a
column inside the tile, such as the line buffer, are sized by
``MaxTileCtuCols`` and ``MaxTileBlockCols``.

tme_regs
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - apb_req_i, apb_rsp_o
     - in, out
     - APB4 slave, type parameters apb_req_t and apb_rsp_t
   * - irq_o
     - out
     - Level interrupt
   * - job_o, job_start_o, abort_o
     - out
     - Running job, start pulse, abort pulse (all from registers)
   * - busy_o
     - out
     - A job runs or drains
   * - program_o
     - out
     - ``program_t`` copied at job start, stable while the job runs
   * - lambda_qp_i[l], lambda_o[l]
     - in, out
     - One lookup port per lane, lambda of QP one cycle after the QP
   * - job_end_i
     - in
     - Pulse: last record accepted and last write response received
   * - job_ended_i
     - in
     - Level: the ports have seen the job's last record beat and last write
       response, from the cycle of the later one, up to two cycles ahead of
       job_end_i, until job_end_i. An ABORT write is judged against it
   * - abort_done_i
     - in
     - Pulse: the abort drain is complete
   * - marked_i, wr_err_i
     - in
     - Pulses: a marked record was accepted, a write response was an error
   * - budget_stop_i
     - in
     - Pulse: a record with a lane budget-stop flag was accepted
   * - rd_err_valid_i, rd_err_i
     - in
     - ``err_report_t`` of the first error beat of a read burst, a cycle after the beat
   * - wr_err_valid_i, wr_err_i
     - in
     - ``err_report_t`` of a write error response, a cycle after the response

tme_rd
------

Generic AXI4 read engine with four request streams, index 0 source and QP, 1
and 2 strips of L0 and L1, 3 motion field, using the stream index as ARID.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - req_valid_i[4], req_ready_o[4], req_i[4]
     - in, out, in
     - ``rd_req_t``: byte address, beats at full bus width (1 to 16), tag.
       A request holds until it is taken, except that it may be dropped in
       the cycle of ``drop_i``
   * - beat_valid_o[4], beat_o
     - out
     - ``rd_beat_t`` of the beat returned this cycle, at most one stream valid.
       Beat numbers run on across a 4 KB split. No back-pressure: the requester
       reserves landing space before it raises req_valid
   * - ar_o, ar_valid_o, ar_ready_i
     - out, out, in
     - AXI4 AR channel (``axi_ax_t``)
   * - r_id_i, r_data_i, r_resp_i, r_last_i, r_valid_i, r_ready_o
     - in, out
     - AXI4 R channel, r_data_i is Cfg.AxiDataBits wide
   * - drop_i
     - in
     - Abort: issue nothing more, and drop the data of outstanding bursts
   * - err_valid_o, err_o
     - out
     - ``err_report_t`` of the first error beat of each burst, with its ARADDR
       and stream, a cycle after the beat
   * - idle_o
     - out
     - No burst outstanding and nothing waiting

tme_rd knows nothing of CTUs or tiles. Every request arrives as a 32-bit byte
address from tme_win, which decides which source rows, QP bytes, field-in
entries and strips a tile job reads. A row of a picture 8192 samples wide at
10 bits spans 16 KB, so its requests differ from those of a narrower picture
only in their addresses, and the 4 KB split treats them alike.

A burst takes its credit when it is granted and returns it in the cycle after
its last beat, so no R channel input reaches the credit count within a cycle.
The limit of 64 then counts a finished burst for one more cycle. idle_o leaves
that credit out, so during a drop it can rise in the cycle after the last beat
of the last burst.

tme_win
-------

Owns the fetch of CTU n+1, the full-precision rings (one per lane), the source
CTU buffers and the landed and error bits. It forms every read request, keeps
the QP byte and the five temporal entries of each CTU, forwards every source
and strip beat to the tme_hv of the lane, and issues the fetch tokens and marks.
Ring slots are released by ``search_done_i`` (H and V strips of the oldest
searched CTU are no longer needed) and by ``window_done_i`` (the full-precision
window of the oldest CTU is no longer needed; in this revision tme_top drives
it when the CTU's record has been sent). A source buffer is released by
``search_done_i`` and ``refine_done_i`` together, so the source of CTU n+1 can
land while the record of CTU n-1 is still being sent.

The fetch and the strip walks copy the job fields they use at the job start,
so their address adders start at registers, and tme_win asserts that
``job_i`` holds while the job runs. An abort stops the walks at the next edge,
so a read request can still be valid in the cycle of ``abort_i``. tme_rd drops
whatever it takes in that cycle, because its ``drop_i`` is the same pulse.

Refinement reads the full-precision rings and the source buffers through ports
that grant a request when its RAM bank is free that cycle. Every strip slot of
a ring has Cfg.FmeRate / 64 one-port banks (four in the large build, one in the
small one), and ring row r is placed in bank r modulo that count.

A reference requester presents each read a cycle before it makes it
(``fme_next_*``). In that cycle we look up the slots that hold the strips of
its first and last column, the bank and bank row of its clamped picture row,
and which of its 16 samples lie past the left or right picture edge, and
register all of it. A read is refused when a requester of a lower slot, with
both of its strips landed by then, presented a read for the same bank of a
strip that the two share in the same cycle, whether or not that read is made
or granted. We work
this out with the lookup too, so in the cycle of the read the grant is an AND
of registers and the RAMs take their enables and rows from the registered
claims.

A cycle later the granted requester takes the words of its two strips (the same
strip twice when its 16 columns fit in one), shifts the 128 samples down by the
column of its first sample within the strip, and replaces every sample past a
picture edge with the edge sample. For example, a read at x = -3 in a 200-wide
picture takes strip 0 twice and shifts by 61, and samples 0 to 2 take column 0.
A read at x = 190 takes strips 2 and 3, shifts by 62, and samples 10 to 15 take
column 199. The size of this path grows with the log of the strip width, plus
one AND-OR select of two strip words per requester.

A read whose strips had not both landed when it was presented is refused. The
requester presents it again later, possibly after other reads. In the block
this never happens, because the loaders start only on landed strips and own
different banks in every cycle, and tme_win_lane asserts that every read that
is made is granted.

A requester need not make the read it presented. The grant is worked out from
the presented read alone, so such a read is still granted when nothing blocks
it. Its grant reads the RAMs, the samples are dropped, and it blocks a
requester of a higher slot that asks for the same bank of a shared strip, as
any presented read does. A loader leaves a presented read unmade in the cycle
after a refusal and in the cycle after a stop (see tme_fme). Since no read of
the block is refused, tme_win_lane asserts that a grant goes untaken only in
the cycle after an abort or a job start.

Each source bank has a read port and a write port and holds its rows of both
buffers. There is one bank per refinement reader, rounded up to a power of two
(eight in the large build, one in the small one). Source row r of buffer b is
placed in bank r modulo that count, at entry b x 64 / count + r / count. Source
reads follow the reference reads. Each reader presents its next row a cycle
ahead (``fme_src_next_*``), and we register its bank, its bank entry and
whether a reader before it asks for the same bank in the same cycle, so the
grant is again an AND of registers. The first reader of a bank wins, which is
the fixed order of lane 0 slot 0 first. In the block this never refuses a read,
because every loader owns a different source bank in each cycle. A presented
source read may go unmade in the same way as a reference read. The source
buffer (``fme_src_buffer_i``) is taken in the cycle of the read, not when the
read is presented, so the buffer that alternates per CTU needs no rule of its
own here. A
landing row always takes the write port of its bank, and the bottom fill of a
buffer waits a cycle when a landing row or the other buffer's fill writes the
same bank. The writer of a strip or of a source buffer never meets a reader,
because refinement only reads slots that have landed and buffers whose source
is in.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - rd_req_valid_o[4], rd_req_ready_i[4], rd_req_o[4], rd_beat_valid_i[4], rd_beat_i
     - out, in
     - To and from tme_rd
   * - fetch_valid_o, fetch_ready_i, fetch_o
     - out, in
     - ``fetch_info_t`` token to the search stage
   * - mark_valid_o, mark_o
     - out
     - ``mark_t`` per CTU in raster order
   * - hv_beat_valid_o[lane], hv_beat_o
     - out
     - Source and strip beats for tme_hv (type defined by tme_win and tme_hv
       in tme_pkg)
   * - search_done_i, refine_done_i, window_done_i
     - in
     - Release pulses, one per CTU in order
   * - fme_next_en_i[lane][slot], fme_next_x_i, fme_next_y_i
     - in
     - The reference request that the slot will make in the next cycle
   * - fme_ref_en_i[lane][slot], fme_ref_x_i, fme_ref_y_i, fme_ctu_y_i[lane]
     - in
     - 16 reference samples from picture position (x, y) for the CTU row of
       fme_ctu_y_i. The position is clamped into the picture and into the
       rows the ring holds. A request must be the one presented on
       ``fme_next_*`` in the cycle before, but a presented request may be left
       unmade. The picture size and CTU row must hold while requests are
       presented
   * - fme_ref_gnt_o, fme_ref_data_o
     - out
     - Grant of the request presented in the cycle before, when its strips had
       landed by then and no request of a lower slot whose strips had landed
       was presented for the same bank of a shared strip. The grant comes
       whether or not the request is made. Samples a cycle after the grant
   * - fme_src_next_en_i[lane][slot], fme_src_next_y_i
     - in
     - The source request that the slot will make in the next cycle
   * - fme_src_en_i[lane][slot], fme_src_x_i, fme_src_y_i, fme_src_buffer_i
     - in
     - 8 source samples from (x, y) of the CTU in the given source buffer.
       Columns past 63 read column 63. A request must be the one presented
       on ``fme_src_next_*`` in the cycle before, but a presented request may
       be left unmade
   * - fme_src_gnt_o, fme_src_data_o
     - out
     - Grant of the request presented in the cycle before, lane 0 slot 0 first
       among presented requests for the same bank, whether or not the request
       is made. Samples a cycle after the grant
   * - idle_o
     - out
     - No fetch in progress

Tiles
~~~~~

tme_win walks only the CTUs of the job's tile, row by row from the tile's first
column to its last (the tile scan), and every pointer, token, mark and beat
carries picture coordinates of up to 128 CTU columns and 68 CTU rows. The
release pointers follow the same scan, and the last CTU of a tile row frees
the rest of its row from both rings. With the default tile the walk is the
raster scan of the picture, and every request and cycle is as before.

Windows do not stop at the tile edge, and samples are padded only at the
picture's edges. A CTU at column c needs strips c - Side to c + Side for its
search and c - Side - 1 to c + Side + 1 for refinement, where Side is
RangeX / 64 (2 in the large and tile builds, 1 in the small one). Inside a
tile row, CTU c fetches strip c + Side, and strip c + Side + 1 arrives with
the next CTU. At a tile edge no CTU of the tile fetches the outer strips, so
the fetch of a CTU is:

.. list-table::
   :header-rows: 1

   * - CTU of the tile row
     - Large and tile builds
     - Small build
   * - First
     - c - 3 to c + 2
     - c - 2 to c + 1
   * - Last
     - c + 2 and c + 3
     - c + 1 and c + 2
   * - Only one (a tile of one column)
     - c - 3 to c + 3
     - c - 2 to c + 2
   * - Any other
     - c + 2
     - c + 1

Only strips inside the picture are fetched, and only strips outside the
picture count as landed at once. With the default tile the first CTU of a row
has no strips left of the picture and the last none right of it, so the rule
gives the fetch of the picture scan. Strips c - Side - 1 of a first CTU and
c + Side + 1 of a last CTU lie in no search window of the tile. They take a
full-precision slot but no H slot, and their beats are not sent to tme_hv.

A strip is fetched only when the next slot of the full-precision ring is free
and, if it goes to the H ring, the next H slot too. A slot is freed only when
no window of a CTU still in flight reaches it, so a fetch never writes a slot
that the search or refinement still reads. At a tile-row change the last CTU
(r, l) of the row keeps its refinement window until its record is sent, while
the first CTU (r + 1, f) of the next row lands its strips, and the ring can be
too small for both. The next row's first fetch then waits for the slots of
(r, l), which is correct but adds that wait to the row change. For the two
tiles of a 7680-wide picture (columns 0 to 59 and 60 to 119) the rings need:

.. list-table::
   :header-rows: 1

   * - Tile
     - Full-precision slots
     - H slots
   * - Left
     - 7 of (r, 59) (56 to 62), 3 of (r + 1, 0) (0 to 2), 1 of (r + 1, 1) (3): 11
     - 5 of (r, 59) (57 to 61), 3 of (r + 1, 0): 8
   * - Right
     - 4 of (r, 119) (116 to 119) and 115 of (r, 118) until its release, 6 of
       (r + 1, 60) (57 to 62), then 63 for (r + 1, 61) once 115 is free: 11
     - 3 of (r, 119) (117 to 119), 5 of (r + 1, 60) (58 to 62): 8

The tile build (``TmeCfgTile``, 11 full-precision and 8 H slots per lane)
therefore changes the tile rows of these tiles without a wait, and the large
build (8 and 6) waits at each of them. The small build (6 and 4) needs 8 and 5
at the same tiles and waits too. A tile with both edges inside the picture
needs up to 7 + 6 + 1 = 14 full-precision and 5 + 5 = 10 H slots, so it waits
in every build, as does a tile of one column unless the picture is narrow. At
a row change at the picture edges the strips outside the picture take no slot,
and the rings of every build are exactly full, as before.

We check the rings with two assertions. tme_win_ring keeps what each slot
holds and checks at every row written that the strip it replaces is outside
the refinement window of every CTU from the oldest unreleased one
(``window_done_i``) to the one last tokened. tme_hv does the same for the H
and V slots against the search window of the CTU it searches.

The refinement request positions (``fme_*_x_i``, ``fme_*_y_i``) stay 14 bits
signed. A read at column 8191 lies right of every picture's last column, so
all its 16 samples take that column, as they would for any read further right.

tme_hv
------

One per lane. Truncates and stores the source CTU (double buffer) and the H
ring, transposes strips into the V ring, and runs the 32x32 reference pixel
array from ``arr_cmd_t`` commands. In the small build an evaluated candidate
keeps the command port busy for four cycles, one per 16x16 quadrant.

A transposition turns the strips that tme_win fetched for the CTU into V
columns: every strip of the search window inside the picture for the first
CTU of a tile row (five in the large and tile builds, three in the small one,
which the V ring holds), and strip c + Side for the others. Positions are in
picture coordinates, and a window reaches up to sample 8191 + 191 at the right
edge of an 8192-wide picture, so the array's coordinates are 15 bits signed.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - beat_valid_i, beat_i
     - in
     - Beats forwarded by tme_win
   * - cmd_valid_i, cmd_ready_o, cmd_i
     - in, out, in
     - ``arr_cmd_t`` from tme_seq. Reload, shift by one or two down, left or
       right, transpose the strip that arrived for the CTU, release a CTU's
       source buffer
   * - sad_valid_o, sad_pass_o, sad_tag_o, sad_ref_o, sad_src_o
     - out
     - To tme_sad, one Cfg.SadDim square of 5-bit samples per cycle;
       sad_pass_o is the quadrant in z-order (always 0 in the large build)

tme_sad
-------

One per lane, a fixed-latency pipeline with no stall.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - sad_valid_i, sad_pass_i, sad_tag_i, sad_ref_i, sad_src_i
     - in
     - From tme_hv
   * - pu_valid_o, pu_tag_o, pu_sad_o
     - out
     - Once per candidate: the raw 5-bit SAD of every PU of the unit in the
       unit's PU order (Cfg.PusPerQuarter entries of RawSadBits). For D only
       the first Cfg.PusPerD entries are meaningful

tme_seq
-------

One per lane. Runs the program over the units, issues array commands, counts
cycles against the budget, and drains.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - program_i
     - in
     - From tme_regs
   * - fetch_valid_i, fetch_ready_o, fetch_i
     - in, out, in
     - Token of the next CTU to search, popped in the cycle after the start
       handshake with tme_mvp
   * - start_valid_o, start_i, start_ready_i
     - out, in, in
     - Asks tme_mvp for the CTU's predictors (``unit_start_t`` per unit);
       start_ready_i rises when they are fixed, after the line-buffer wait
   * - prior_i
     - in
     - ``imv_t`` per unit, the current best of the unit's 2Nx2N PU
   * - cmd_valid_o, cmd_ready_i, cmd_o
     - out, in, out
     - To tme_hv
   * - done_valid_o, done_ready_i, done_o
     - out, in, out
     - The searched CTU with its ``search_info_t`` (cycles and budget stop;
       tme_mvp fills QP, lambda and MVPs), after the last candidate has left
       the SAD pipeline and been tracked

The sequencer takes the token's picture position as it comes and copies it
into every array command, so a tile job reaches tme_hv with columns up to 127
and rows up to 67. Nothing else in it depends on the tile. Start points are
built from the predictors that tme_mvp hands over, and tme_mvp is where a left
CTU or line-buffer entry outside the tile is made unavailable. The clamp of a
start point is to the job's search range, which does not change at a tile
edge.

tme_mvp
-------

One per lane. Line buffer of the lane, left results, MVP and predictors,
lambda, the trackers of all PUs of the lane and the double-buffered results.

The unit sees only the CTUs of the job's tile, in the tile scan, and every
position at its ports is a picture position (the fetch token, the marks and
``line_i.block_col``). The line buffer (256 entries) and the marked flags of
two CTU rows (64 each) are indexed from the tile's first CTU column F, so we
subtract 4F from a block column and F from a CTU column on the way in. A tile
of up to 64 columns can therefore lie anywhere in a picture of 128. The left
CTU of column F is never a predictor, the D unit reads block column 4cx+3
instead of 4cx+4 at the tile's last column L, and the wait for the row above
counts the tile's CTUs, ``tile_cols`` per row. The start and line counts are
13 bits wide, enough for a tile of 64 x 68 CTUs. With the whole-picture tile
(F = 0) all of this reduces to the earlier rules, cycle for cycle.

The trackers are kept in flops. Every candidate reads, compares and rewrites
the trackers of all PUs of its unit in the cycle it is costed: 41 trackers of
83 bits (3,403 bits) in the small build, which sends a candidate at most every
four cycles, and 81 trackers (6,723 bits) in the large build, which sends one
every cycle. A register file serves 46 or 64 bits a port and cycle, so holding
five unit rows of 6,723 bits would take 106 macros with five of their 32 or 64
rows used, against 27,971 flops. In the small build, four cycles per
candidate would allow 20 macros of 32 x 46 at 20 of their 32 rows, whose area
with the placement halo (4,193 um2) is no less than that of the 14,027
tracker flops of the five units (4,090 um2 before their enable multiplexers).
It would also add three cycles to every update and need a second read port
for the result copy.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - start_valid_i, start_o, start_ready_o, fetch_i
     - in, out, out, in
     - Predictor request from tme_seq, with the CTU's ``fetch_info_t``
   * - prior_o
     - out
     - Current best integer MV of each unit's 2Nx2N PU
   * - pu_valid_i, pu_tag_i, pu_sad_i
     - in
     - From tme_sad
   * - lambda_qp_o, lambda_i
     - out, in
     - Lookup in tme_regs
   * - mark_valid_i, mark_i
     - in
     - Settled marks, for the left predictor
   * - line_valid_i, line_i
     - in
     - ``line_update_t`` from tme_out, lane entries of the bottom block row
   * - line_done_i
     - in
     - Pulse: all line-buffer writes of one CTU are done (for the wait rule)
   * - info_o
     - out
     - ``search_info_t`` fields of the CTU last searched (QP, lambda, MVPs)
   * - res_addr_i, res_o
     - in, out
     - Result read port of the output buffer, PU index in, ``pu_result_t``
       one cycle later
   * - res_release_i
     - in
     - Pulse: tme_out has read the oldest buffer

tme_out
-------

Packs records, writes the motion field, and reports job end.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - tok_valid_i, tok_ready_o, tok_i, info_i[lane]
     - in, out, in
     - Searched CTU and its per-lane ``search_info_t``
   * - mark_valid_i, mark_i
     - in
     - Settled marks; a record waits for its CTU's mark
   * - res_addr_o[lane], res_i[lane], res_release_o[lane]
     - out, in, out
     - Result read ports of each lane's tme_fme
   * - bi_addr_o, bi_res_i, bi_release_o
     - out, in, out
     - Result read port of tme_bi, released with the lanes' in a bi-prediction job
   * - rec_req_o, rec_rsp_i
     - out, in
     - AXI4-Stream
   * - aw_o, aw_valid_o, aw_ready_i, w_data_o, w_strb_o, w_last_o, w_valid_o, w_ready_i, b_resp_i, b_valid_i, b_ready_o
     - out, in
     - AXI4 write channels
   * - line_valid_o, line_o, line_done_o
     - out
     - Line-buffer updates to every lane's tme_mvp
   * - record_done_o, job_end_o, marked_o, wr_err_o, idle_o
     - out
     - Pulses and level to tme_regs and tme_top
   * - budget_stop_o, wr_err_report_o
     - out
     - Pulse for a record with a lane budget-stop flag whose last beat has
       left, to tme_top, and the ``err_report_t`` of a write error with its
       AWADDR, to tme_regs
   * - end_on_resp_o
     - out
     - Level: the job ends here with the next write response

record_done_o, marked_o, budget_stop_o, job_end_o and idle_o leave from flops,
one cycle after the last beat of a record or the last write response. Their
sources include TREADY and the input valids, which would otherwise pass from
an input port to an output port of the unit.

tme_top places a skid buffer between rec_req_o and the record port, so a
record leaves tme_out before the sink has accepted it. tme_top holds
marked_o and budget_stop_o until the sink takes the record's last beat and
passes them on to tme_regs a cycle after that handshake. In the same way it
holds the job end until the buffer is empty. For the abort decision it also
works out job_ended_i of tme_regs from end_on_resp_o, the write response at
its port, job_end_o and the buffer, because job_end_o comes a cycle after the
last write response and the job end reaches tme_regs a cycle later still.

The stage takes CTUs in the order tme_win issues them, which is the tile scan,
and every position it handles is a picture position: the record's column, row
and raster index, the field-out address and ``line_o.block_col`` (block column
4cx + i of the picture). The token's ``last_col`` marks the tile's last column
L and ``last_row`` the picture's last CTU row, so the record flags and the job
end follow the tile's last CTU. The row address of the field and the raster
base of a row step on at each ``last_col``. The CTU's room to the right and
below and its number of field entries and block rows are worked out at full
picture width, so the blocks at the right and bottom picture edges are
written exactly as in a whole-picture job, and a tile writes only its own
blocks. Assertions check that each token lies in the tile, follows the tile
scan and carries the flags that match it.

tme_fme
-------

One per lane. tme_fme takes each searched CTU from the search-to-output queue,
copies the lane's integer results out of tme_mvp, refines the 2Nx2N PUs and the
cheapest split of every CU of 16 and above, and hands the CTU on to tme_out
with a result buffer that tme_out reads through the same ports it would use on
tme_mvp. With the job's refinement flag clear the copy is all it does, so the
integer results pass through unchanged.

The unit is built from tme_fme_table (the walk of the PU order during the copy,
the split choice and the integer MVs of each group), tme_fme_issue (the group
buffers and the issue of regions to the slots), one tme_fme_load and
tme_fme_slot per slot, tme_fme_track (sums, costs and winners), tme_fme_result
(the write-out of the winners and the result RAM) and, in the large build,
tme_fme_final (the final pass and the stream to tme_bi).

Datapath
~~~~~~~~

The datapath has Cfg.FmeRate / 64 block slots (four in the large build, one in
the small one). Every cycle a slot takes one 8x8 region of one PU at one
quarter-sample position, interpolates it with the HEVC filter (horizontal pass
over 15 rows, then vertical), subtracts it from the source and forms the
region's SAD and Hadamard SATD. A region is an 8x8 area anchored at the PU's
top-left corner. PUs with a side of 4 or 12 use the same regions with a mask of
the 4x4 blocks that lie inside the PU, and their SATD is the sum of the masked
4x4 transforms. Regions of the same cycle can belong to different PUs and
positions, so an 8x8 PU fills a slot as well as a 64x64 one.

Each slot has its own patch buffer and loader. A region's patch is the 16x16
reference block at the PU's integer MV, from 4 samples left and above the
region to 4 right and below its far edge (the 8-tap halo plus one sample each
way for the fractional neighbours), and the region's 8x8 source block. The
loader reads up to one 16-sample reference row and one 8-sample source row per
cycle, and a region takes 16 cycles to load. Patches are kept for three groups:
the one waiting for its quarter step, the one in its half step and the one
being loaded. A group's patches are loaded once its CU words have been copied,
and a buffer is reused once the last patch read of its group has been made (see
Groups and steps).

A slot reads one whole patch with its source block each cycle, 2,560 bits in
the small build and 3,200 in the large one, so the patch buffer is as wide as
that and 3 x 64 / slots entries deep (192 and 48). Three buffers fill only
three quarters of a power-of-two depth. In the small build we therefore cut
each entry in two halves and keep them in three RAMs of 128 entries: buffer b
keeps its first half in rows 0 to 63 of RAM b and its second half in rows 64 to
127 of RAM b + 1 (mod 3). Entry 5 of buffer 2, for example, is row 5 of RAM 2
and row 69 of RAM 0. An entry then takes one row in each of two RAMs, every
macro is full, and a slot needs 60 register-file macros instead of 80. The
large build keeps 48 entries in 50 macros of 64 rows, because reading 3,200
bits in one cycle takes 50 macros of 64 bits whatever their depth.
``tme_fme_patches`` picks the shape with the smaller macro area and decodes
each read and write into its RAMs. Each RAM is a ``tme_fme_patch_ram``, which
cuts it by macro columns into pieces of at most seven macros, three pieces of
six or seven per RAM in the small build and eight in the large one. The issue
and the loader present each patch read and write a cycle ahead, and every piece
registers its own copy of the enables and addresses, because one net to all 20
or 50 macros of a RAM was too slow before layout. Synthesis would join these
equal copies back into one register, so they carry the keep attribute.

The tracker adds each slot's result into the sums of its PU. It decodes the PU
of every valid result a cycle ahead, from the slot's valid and tag one stage
before its output, so the sums start from a register rather than from the
valid and the compare of the tag.

The horizontal pass does not pick the 15x15 window out of the patch. It filters
all 16 rows of the patch at the nine positions where a window row can start,
and the window is picked from these half sums in the next stage, where the
halves are added. The pick depends on the sign of the region's offset, and its
select reaches every sample, which left too little of the cycle for the filter
taps behind it.

The vertical pass registers four sums of two taps each and adds them in the
next stage, where the result returns to 14 bits. Two sums of four taps had
only a few picoseconds to spare in the large build and missed the clock in the
tile build.

The SATD block registers the 4-point transforms of the rows apart from those
of the columns, because the residual, its clip and all four butterfly levels
of the 4x4 transforms did not fit in one cycle behind the interpolator's
output in the large build. A region's result leaves the slot ten cycles after
its issue: one cycle for the patch read, five in the interpolator and four in
the SATD block (row transforms, column transforms, the last 8x8 stage with the
magnitudes, and the sums).

The loaders of a lane share the ring banks of tme_win, and the loaders of both
lanes share the source banks. We keep them apart with a bank phase, a 3-bit
count from reset that every lane runs on the same clock. In the cycle with
phase p, loader s of lane l owns ring bank (p + s) mod 4 and source bank
(p + 4l + s) mod 8, and it asks only for a row that lies in a bank it owns.
Over any 16 cycles a loader owns each ring bank four times and each source
bank twice, which covers the 16 reference rows and 8 source rows of a region.
For example, loader 2 of lane 0 with a patch starting at ring row 41 (bank 1)
owns bank 0 at phases 2 and 6, where it reads the next of patch rows 3, 7, 11
and 15, and bank 1 at phases 3 and 7, where it reads the next of rows 0, 4, 8
and 12. The loaders therefore never meet, and every request is granted at
once. The small build has one loader per lane, one ring bank and one source
bank, so its loader owns both banks in every cycle and the phase plays no part.

A loader presents its next reads a cycle ahead, and it presents the reads that
follow if every read of the current cycle is granted. The next reference row is
picked with the current row counted as read, and the next region's first reads
are presented when the region would complete with the current reads. The
presented reads thus come from the loader's registers, the bank phase and the
registered CTU and job fields, and no grant, abort or job start reaches
``ref_next_*`` or ``src_next_*`` within the cycle. The loader's own state still
follows the real grants. After a refusal the presented reads may be wrong, so
the loader makes no read in the next cycle and presents again from its state.
A refusal is a low grant of a read that the loader made. The grant of a read
that was presented but not made is ignored, whether it is high or low. A row
lost to a refusal, and every row that the loader would have read in the cycle
it skips, is read the next time the loader owns its bank, so a refusal delays
the region by more than the skipped cycle. In the large build a lost reference
row waits up to four cycles for its ring bank and a lost source row up to
eight for its source bank. In the small build, where the loader owns its only
banks in every cycle, a refused reference read delays the region by two cycles
and a refused source read by at least one. After a stop the loader is idle, and the reads it presented
in the cycle of the stop are not made either. No read of the block is refused,
so none of this changes a cycle of the block.

Rows that fall outside the picture or the ring would be clamped by tme_win to
an edge row, which lies in a bank that another loader owns. The loader clamps
them itself instead. It reads each distinct row of the patch once and writes
an edge row into every patch row that takes it, so a patch whose top row lies
10 rows above the picture reads only picture rows 0 to 5. A region still takes
its 16 cycles, so the cycles of a CTU stay independent of the MVs.

Groups and steps
~~~~~~~~~~~~~~~~

The PUs of a CTU are refined in 22 groups. Every group has a fixed number of
regions, R, whatever split the integer costs chose, and a split that needs
fewer regions leaves the rest of its share idle.

.. list-table:: Groups in order
   :header-rows: 1

   * - Group
     - PUs
     - R, large
     - R, small
   * - D 64
     - 64x64 2Nx2N
     - 64
     - 64
   * - D 64 split
     - Both PUs of the 64x64 CU's split
     - 64
     - 64
   * - Qk 32
     - 32x32 2Nx2N of quarter k
     - 16
     - 16
   * - Qk 32 split
     - Both PUs of the 32x32 CU's split
     - 16
     - 16
   * - Qk 16
     - Four 16x16 2Nx2N
     - 16
     - 16
   * - Qk 16 split
     - Both PUs of each 16x16 CU's split (AMP needs 6 regions per CU)
     - 24
     - 16
   * - Qk 8
     - Sixteen 8x8 2Nx2N
     - 16
     - 16

The two D groups come first, then the five groups of Q0, Q1, Q2 and Q3. The D
PUs are the first in the copy, so the loader can start on the largest groups
after 13 (large) or 5 (small) copied entries and hide their load behind the
rest of the copy. A group runs a half step (the 9 half-sample positions) and later a
quarter step (the 8 quarter-sample neighbours of each PU's half-sample
winner). A step is position-major. For every position in turn the regions are
dealt to the slots in order, region r to slot r mod S, so a step of a group
takes T = ceil(R / S) cycles per position, 9T for the half step and 8T for the
quarter step.

The winner of a half step is known only after the filter, transform, sum and
compare pipeline, which is 17 cycles deep. We therefore interleave the groups
so that each group's quarter step follows the half step of the next group:

``H(0) H(1) Q(0) H(2) Q(1) H(3) Q(2) ... H(21) Q(20) Q(21)``

The shortest step is 8 x 4 = 32 cycles in the large build and 128 in the small
one, more than the pipeline depth, so the slots never wait for a winner. A half
step also waits until every patch of its group has been loaded. Loading group
g + 2 starts when the quarter step of group g - 1 frees its buffer.

A buffer is freed when the quarter step of its group is done, in the cycle its
winners leave the tracker (``step_done``). Every patch read of the step then
lies more than ten cycles back, behind the slots and the tracker. A group with
a final pass keeps its buffer until the pass has issued its last cycle, however
long tme_bi holds the stream. The winners are written out to the result RAM
after the free, and the write-out needs only the group's splits, so
tme_fme_result copies them when the step ends. The next group's CU words can
be written into the buffer's context three cycles after the free, and its
loader writes the first patch row later still.

Three assertions check the rule. A read of a step (``a_step_reads_own`` in
tme_fme_issue) and a read of a final pass (``a_final_reads_own`` in tme_fme)
must find their own group loaded in the buffer, and a loader may write only
into the buffer of the group it loads, before that group counts as loaded
(``a_write_loading`` in tme_fme). A buffer refilled under any reader fails one
of them.

Final predictions
~~~~~~~~~~~~~~~~~

In the large build, a job with the bi-prediction flag gives each 2Nx2N group
(D 64, and Qk 32, Qk 16 and Qk 8 of every quarter) a third pass of one
position, its final MV, and the lane streams the predictions to tme_bi. With
refinement the pass starts when the group's quarter step is done, and without
it as soon as the group's patches are loaded, with the final MV at 4 times the
integer best. Only the 2Nx2N groups are then loaded. The 13 groups hold 256
regions, so the pass is 64 slot cycles per CTU.

The pass takes the 14-bit intermediate samples off the slots after the
vertical filter, ahead of the rounding and the SATD, and writes them with the
source block into a buffer of two beats. The slot pipeline cannot stop, so a
pass cycle is issued only against a free place in the buffer, and it takes the
slots for that cycle ahead of the running step, which simply resumes in the
next cycle. A quarter step does not start while a pass is still waiting to be
issued, and a group's patch buffer is freed only after its pass. With an
always-ready tme_bi the pass adds 106 cycles to a CTU (2,949 instead of
2,843). A buffer of four beats would save about 50 of them, at twice the
14,200 flops of the two-beat buffer.

.. list-table:: Final-prediction stream, one per lane
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - bi_valid_o, bi_ready_i
     - out, in
     - A beat of four blocks is offered and taken. The beat is held unchanged
       while ready is low
   * - bi_o[4]
     - out
     - ``bi_block_t`` per slot: valid, entry (0 to 84), first and last block
       of the entry, final MV, MVD length against the unit's MVP (both
       components), 64 intermediate samples and 64 source samples in raster
       order
   * - bi_lambda_o
     - out
     - Lambda of the CTU, stable while bi_valid_o is high

The beats come in bi-prediction entry order, entry 0 (D's 64x64) and then for
each quarter its 32x32, its four 16x16 CUs and its sixteen 8x8 CUs in
z-order, and the blocks of an entry in raster order. A beat is therefore four
consecutive blocks of one large PU, or one 16x16 PU, or four 8x8 PUs, and a
CTU is 64 beats. The lane offers the CTU to tme_out only after its last beat
has been taken. An abort or a job start empties the buffer, and results still in
the slots are dropped for the next 15 cycles. The small build has no pass, and
its stream stays idle.

Cycles per CTU
~~~~~~~~~~~~~~

The slots need 17 x 120 = 2,040 cycles per CTU in the large build and
17 x 448 = 7,616 in the small one. A step also spends one cycle to latch the
half-sample winners before it starts. One loader per slot needs 16 cycles per
region, which is as much as the slots need for the region's 17 positions, so
refinement is bound by the loader and not by the datapath. A loader also
spends three cycles on describing the first region of each group before its
reads start. A loader that has finished its group can wait for a buffer, and a
buffer is freed only when its group's quarter step has left the tracker, or
when its final pass has been issued, so the depth of the slot and tracker
pipeline counts as well. The write-out of the winners does not, because it
runs after the free. The unit testbench grants every read at once and measures
the cycles from the token's acceptance to the offer to tme_out (``fme_large``,
``fme_bi_large`` and ``fme_small`` in ``make test``):

.. list-table:: Refinement cycles per CTU and lane
   :header-rows: 1

   * - Job
     - Large
     - Small
   * - Refinement on
     - 2,843
     - 9,365
   * - Refinement and bi-prediction on
     - 2,949
     - none
   * - Refinement off, bi-prediction on
     - 1,272
     - none
   * - Refinement off (copy only)
     - 341
     - 173
   * - CTU period
     - 3,137
     - 12,549

The cycles depend only on the build and the job's refinement and
bi-prediction flags (with an always-ready tme_bi), never on the content, the
chosen splits or the AMP flag, because a region that a split
leaves idle or that clamping shortens still takes its 16 load cycles. The two
lanes of the large build therefore finish every CTU in the same cycle. A loader
that reads two reference rows a cycle would make refinement bound by the
datapath (about 2,150 and 7,900 cycles). That needs eight ring banks per strip
slot and two read ports per loader in tme_win.

In the top level the loaders are granted every read as well, so refinement of
a CTU takes the same cycles as in the unit testbench. The throughput run
(``top_refine_throughput``, two CTU rows of a 3840-wide picture, one
reference, 64 cycles of read latency) measures the whole pipeline:

.. list-table:: Top-level throughput with refinement
   :header-rows: 1

   * - Build
     - Cycles per CTU
     - Target
   * - Large, 10 bits
     - 2,895
     - 3,100
   * - Small, 8 bits
     - 9,423
     - 12,500

In the large build the period is longer than refinement alone, because the
source of CTU n+1 can only be fetched once refinement of CTU n-1 has released
its source buffer, and the search of CTU n+1 follows that fetch.

Tiles and picture positions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Refinement does not know the tile. Its windows reach across a tile edge like
any other column, and tme_win fetches the strips they need. The CTU's column
and row are picture positions of 7 bits each, up to 127 and 67. The
reference column of a read can then pass 8191 (8128 + 56 + 127 - 4 = 8307 for
the last CTU of an 8192-wide picture), which a 14-bit signed port cannot
carry. The loader presents such a read at column 8191 instead. No picture has
a column past 8191, so tme_win returns the picture's last column for all 16
samples of either read. The loader works out
the column when it describes the region and registers it, so the presented
read carries no adder. The cycles per CTU do not change.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - tok_valid_i, tok_ready_o, tok_i, info_i
     - in, out, in, in
     - Searched CTU and the lane's ``search_info_t``
   * - mark_valid_i, mark_i
     - in
     - Settled marks. A CTU starts only after its own mark, when every strip
       of its refinement window has landed
   * - up_addr_o, up_res_i, up_release_o
     - out, in, out
     - Result read port of the lane's tme_mvp
   * - ref_rd_en_o[S], ref_rd_gnt_i, ref_rd_x_o, ref_rd_y_o, ref_rd_data_i
     - out, in, out, out, in
     - 16 reference samples from picture position (x, y), a cycle after the
       grant, with x at most 8191. Positions outside the picture read the
       nearest edge sample.
       After a request of either kind that is not granted, the loader makes
       no request in the next cycle
   * - ref_next_en_o[S], ref_next_x_o, ref_next_y_o
     - out
     - The reference request of the next cycle if every request of this
       cycle is granted. It is driven from registers only, and it is not
       made after a refusal or a stop
   * - src_rd_en_o[S], src_rd_gnt_i, src_rd_x_o, src_rd_y_o, src_rd_data_i
     - out, in, out, out, in
     - 8 source samples of the CTU from (x, y), a cycle after the grant.
       The row is 6 bits wide, so an AMP region below the CTU's last row
       (rows 64 to 67 of a 16x4 PU at y = 60) reads the top rows of the same
       buffer. Those samples only fill 4x4 blocks outside the PU, which are
       masked
   * - src_next_en_o[S], src_next_y_o
     - out
     - The source request of the next cycle if every request of this cycle
       is granted, in the same way
   * - bi_valid_o, bi_ready_i, bi_o, bi_lambda_o
     - out, in, out, out
     - Final-prediction stream to tme_bi
   * - ctu_y_o, src_buffer_o
     - out
     - CTU row of the refined CTU (0 to 67) and its source buffer, which
       alternates per CTU from the job start
   * - out_valid_o, out_ready_i, out_tok_o, out_info_o
     - out, in, out, out
     - Refined CTU to tme_out
   * - res_addr_i, res_o, res_release_i
     - in, out, in
     - Result read port for tme_out, ``pu_result_t`` one cycle after the
       address
   * - idle_o
     - out
     - No CTU in progress and nothing offered, for the abort drain

tme_bi
------

Large build only. tme_bi pairs the final-prediction streams of the two lanes'
tme_fme, forms the bi-prediction of every 2Nx2N PU with its SAD, SATD and cost,
and keeps the 85 results of a CTU for tme_out.

A beat is taken only when both lanes offer one, and ready goes to both lanes in
the same cycle. Each of the four blocks of a beat has its own datapath
(``tme_bi_block``): the average with its clip to the sample range, the
residual, its magnitude for the SAD and its clamp for the SATD, then the 8x8
Hadamard transform as six butterfly passes, two per registered stage, and the
magnitude sums, two adder levels per stage. The block's SAD and normalized
SATD leave it 11 cycles after the beat. Four more stages follow: the sums of the
beat, the running sums of the entry, the shift to 8-bit units with the cost,
and the RAM write. A beat whose first block does not end its entry holds four
blocks of one PU and adds to the running sums. Any other beat holds four 8x8
PUs, and each of its blocks is a result of its own. A beat's results are
written 15 cycles after it is taken. Synthesized alone at the slow corner,
tme_bi takes about 24,900 um2 (36,000 flops and eight 64x64 register files)
and meets the 2,604 ps clock with 427 ps to spare by the synthesis estimate.

Entry e is stored in RAM e mod 4 at word e / 4, so the four results of an 8x8
beat go to four different RAMs in one cycle. Each RAM holds two buffers of 32
words, and the MVs are kept at the 12 bits of the record. A buffer is held from
the first beat of its CTU until tme_out releases it, and the first beat of a
CTU waits while both are held. The done token is raised in the cycle after the
CTU's last write, and tme_top joins it with the lanes' refined CTU in front of
tme_out. A CTU takes 64 beats, far fewer cycles than its refinement, so the
buffers stall the lanes only when the record sink is slow.

tme_bi holds no CTU position and needs nothing for tiles.

An abort clears the pipeline and the done tokens but keeps the buffers,
because tme_out sends a record that it has begun to its end and reads its
entries after the abort. A job start clears everything. A job without the
bi-prediction flag takes no beat.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - valid_i[lane], ready_o[lane], block_i[lane][S], lambda_i[lane]
     - in, out, in, in
     - Final-prediction beats of each lane's tme_fme, ``bi_block_t`` per slot,
       and the CTU's lambda. Lane 0 gives the source samples and the lambda
   * - res_addr_i, res_o, res_release_i
     - in, out, in
     - Result read port for tme_out, ``bi_result_t`` of the entry one cycle
       after the address
   * - done_valid_o, done_ready_i
     - out, in
     - One token per CTU once its 85 results are written
   * - idle_o
     - out
     - Nothing in the pipeline, for the abort drain

Tile build and tme_tile2
------------------------

The tile build (``TmeCfgTile``) is the large build with strip rings of 11
full-precision and 8 H strips per lane, so that a tile row changes without a
wait. Its wrapper ``tme_top_tile`` binds the configuration and the large
build's bus types to tme_top exactly as ``tme_top_large`` does, and its file
list ``rtl/tme_tile.f`` adds only the wrapper to the common list.

tme_tile2 holds two tile-build engines (``g_engine[0].u_engine`` and
``g_engine[1].u_engine``, each a ``tme_top_tile``) and the APB decode in front
of them. Address bit 12 picks the engine, and PSEL is ANDed with it for each
engine. The rest of the request, paddr[11:0] included, goes to both engines,
so the engine that is not addressed sees PENABLE and the data but never PSEL.
A flop takes bit 12 in every cycle in which PSEL is high, and the response
multiplexer is steered by that flop rather than by PADDR. Because PADDR holds
from the setup phase to the end of the access, the flop names the addressed
engine in every access phase, and the block's APB outputs come from the
engines' flops through one 2:1 multiplexer with no path from an APB input.
The AXI masters and the record streams are the engines' own ports, and
``irq_o`` is the OR of the two interrupt outputs. The engines share the clock
and the reset and nothing else.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - apb_req_i, apb_rsp_o
     - in, out
     - APB4 slave, type parameters apb_req_t (``apb_tile2_req_t``, 13
       address bits) and apb_rsp_t
   * - axi_req_o[e], axi_rsp_i[e]
     - out, in
     - AXI4 master of engine e (``axi256_req_t``, ``axi256_rsp_t``)
   * - rec_req_o[e], rec_rsp_i[e]
     - out, in
     - Record stream of engine e (``rec_req_t``, ``rec_rsp_t``)
   * - irq_o
     - out
     - OR of both engines' interrupts

The assertions at the end of tme_tile2 check that PSEL reaches at most one
engine and always the addressed one, that the response of every access phase
is the addressed engine's, the outer APB rules (PENABLE only with PSEL, a
setup phase followed by its access, an access held until PREADY, the request
stable from the setup phase to the end of the access), and that PREADY and
``irq_o`` stay low in reset.
