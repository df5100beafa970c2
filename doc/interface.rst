Tealby-ME interface specification
=================================

Tealby-ME estimates motion for one luma picture per job. Software queues jobs
over APB, the block reads the source picture, one or two reference pictures, a
QP map and optionally the prior frame's motion field over one AXI4 master port,
and for every 64x64 CTU it sends one record to mode decision over AXI4-Stream
and writes one row of motion-field entries back to memory. This document
defines everything that can be seen at those ports. The reference model and
every test are written from it, so where the text and the RTL disagree, this
text is the one that is right unless it is changed first.

Both builds are the same RTL with a different configuration struct. Sizes that
differ are given per build as large / small.

.. list-table:: Builds
   :header-rows: 1

   * - Property
     - Large
     - Small
   * - Sample depth
     - 8 or 10 bits per job
     - 8 bits
   * - Reference lanes
     - 2 (L0, L1)
     - 1 (L0)
   * - Build range RX x RY, integer samples
     - [-128,128) x [-64,64)
     - [-64,64) x [-64,64)
   * - AMP and bi-prediction
     - yes
     - no
   * - PUs per lane per CTU
     - 337
     - 169
   * - AXI data width, reads in flight
     - 256 bits, 64
     - 128 bits, 64
   * - Cycles per candidate (P)
     - 1
     - 4
   * - Record length in 128-bit beats
     - 762
     - 172
   * - Drain bound
     - 15,360 cycles
     - 14,592 cycles

The read limit of 64 bursts in flight, with the row bursts of a strip fetch,
keeps 64 x 128 bytes (8 KB, the 16 x 512 bytes of the requirements) in flight
for a 10-bit job on the large build and 64 x 64 bytes (4 KB, the required 8 x
512 bytes) on the small build. An 8-bit job on the large build also has 4 KB in
flight. That is enough, because a CTU's strips are then half the bytes in the
same number of row bursts, so the read latency covered is that of a 10-bit job.

A third configuration, the tile build (``TmeCfgTile``), is the large build with
strip rings of 11 full-precision and 8 H strips per lane instead of 8 and 6, so
that a tile with one edge on the picture's edge changes tile rows without
waiting (see Reads). Everything this document gives for the large build holds
for it, except for that wait and the drain bound, which is 12,288 cycles in the
tile build. Its top wrapper is ``tme_top_tile``, and two of its engines
form the block tme_tile2.

Ports
-----

Every port is synchronous to ``clk_i``. The bus ports are packed structs from
``tme_pkg`` and are passed to the top as type parameters.

.. list-table:: tme_top ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - clk_i
     - in
     - logic
     - Engine and bus clock, 384 MHz in the reference flow
   * - rst_ni
     - in
     - logic
     - Active-low asynchronous reset, released synchronously by the SoC
   * - apb_req_i
     - in
     - apb_req_t
     - APB4 request: paddr[11:0], pprot, psel, penable, pwrite, pwdata, pstrb
   * - apb_rsp_o
     - out
     - apb_rsp_t
     - APB4 response: pready, prdata, pslverr
   * - axi_req_o
     - out
     - axi256_req_t / axi128_req_t
     - AXI4 master AW, W, AR channels with their valids, BREADY and RREADY
   * - axi_rsp_i
     - in
     - axi256_rsp_t / axi128_rsp_t
     - AXI4 AWREADY, WREADY, ARREADY, B and R channels with their valids
   * - rec_req_o
     - out
     - rec_req_t
     - AXI4-Stream record: tdata[127:0], tlast, tvalid
   * - rec_rsp_i
     - in
     - rec_rsp_t
     - AXI4-Stream tready
   * - irq_o
     - out
     - logic
     - Level interrupt, the OR of the enabled interrupt status bits

The top has one parameter ``Cfg`` of type ``tme_cfg_t`` (``TmeCfgLarge``,
``TmeCfgSmall`` or ``TmeCfgTile``) and the type parameters ``apb_req_t``,
``apb_rsp_t``, ``axi_req_t``, ``axi_rsp_t``, ``rec_req_t`` and ``rec_rsp_t``.
The wrappers ``tme_top_large``, ``tme_top_small`` and ``tme_top_tile`` bind
them for each build.

Reset
-----

There is one clock domain and one reset. While ``rst_ni`` is low, no port
accepts or offers a transfer: PREADY, RREADY, BREADY, AWVALID, WVALID, ARVALID
and TVALID are low, and ``irq_o`` is low. RREADY and BREADY come from registers,
rise at the first clock edge after ``rst_ni`` rises and stay high while
``rst_ni`` is high. Reset clears the job queue, the staging and shadow
registers, the status and interrupt bits, the lambda table, the microcode store,
the line buffer and every control state. The first APB access after ``rst_ni``
rises is served normally, with no wait state.

Reset forgets every outstanding AXI transfer. The block must therefore only be
reset in mid-traffic when the AXI interconnect and the stream sink attached to
it are reset in the same event. Otherwise software must abort the running job,
wait for abort-done, and reset only with the queue empty and the engine idle
(STATUS.busy low). A reset that breaks this rule can take stale read data as
samples of the next job, and this is not detected.

APB slave
---------

The slave has no wait states: PREADY is high in every access phase outside
reset. Every register is 32 bits wide at a word address. PSTRB and PPROT are
ignored, and a write always writes the whole word. A read returns the value
that the register held in the setup phase of the access. Reads of reserved bits
return zero. An address with PADDR[1:0] not zero is not in the map. An access to an
address that is not in the map reads zero, writes nothing and answers with
PSLVERR. A write to a read-only register is ignored
and answered with PSLVERR. A read of a write-only register returns zero without
error.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x544D4530
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - build
     - [1:0] lanes, [2] AMP, [3] bi-prediction, [4] 10-bit capable, [15:8] RX, [23:16] RY, [31:24] absolute-difference array side
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] busy (a job is running, an abort drain included), [1] abort drain in progress, [4:2] queue count 0 to 4, [5] queue full, [31:16] tag of the running job, zero when idle
   * - 0x00C
     - ABORT
     - WO
     - --
     - [15:0] tag of the job to abort
   * - 0x010
     - INT_STATUS
     - RW1C
     - 0
     - [0] job done, [1] job rejected, [2] CTU marked, [3] write error, [4] queue overflow, [5] abort done, [6] budget stop
   * - 0x014
     - INT_ENABLE
     - RW
     - 0
     - Same bit positions as INT_STATUS
   * - 0x018
     - DONE_INFO
     - RO
     - 0
     - [15:0] tag of the last job that completed, [31:16] its number of marked CTUs, saturating at 65,535
   * - 0x01C
     - REJECT_INFO
     - RO
     - 0
     - [15:0] tag of the last rejected job, [19:16] its reason code
   * - 0x020
     - ABORT_INFO
     - RO
     - 0
     - [15:0] tag written by the last accepted ABORT write, [16] that write stopped a job
   * - 0x024
     - PUSH
     - WO
     - --
     - Any write copies the staging registers into the job queue
   * - 0x028
     - CYCLES
     - RO
     - 0
     - Clock cycles of the last job that completed, saturating at 0xFFFFFFFF
   * - 0x02C
     - BUDGET_INFO
     - RO
     - 0
     - [15:0] CTUs of the last job that completed whose record has a budget-stop flag set in any lane, saturating at 65,535
   * - 0x030
     - ERR_ADDR
     - RO
     - 0
     - Start address of the burst that returned the first error response of the job (see Job statistics and error capture)
   * - 0x034
     - ERR_INFO
     - RO
     - 0
     - [0] an error response was captured, [3:1] its stream, [5:4] its response code, [31:16] tag of the job
   * - 0x040
     - JOB_SIZE
     - RW
     - 0
     - [13:0] width, [28:16] height, in samples
   * - 0x044
     - JOB_CTRL
     - RW
     - 0
     - [0] 10-bit samples, [2:1] number of references, [3] temporal field present, [4] refinement enable, [5] AMP enable, [6] bi-prediction enable, [11:8] program index, [31:16] job tag
   * - 0x048
     - JOB_RANGE
     - RW
     - 0
     - [7:0] range x, [23:16] range y, in integer samples (value 128 is written as 0x80)
   * - 0x04C
     - JOB_BUDGET
     - RW
     - 0
     - [19:0] search cycle budget per lane per CTU
   * - 0x050
     - SRC_BASE
     - RW
     - 0
     - Source picture byte address
   * - 0x054
     - SRC_STRIDE
     - RW
     - 0
     - Source row pitch in bytes
   * - 0x058
     - REF0_BASE
     - RW
     - 0
     - L0 reference byte address
   * - 0x05C
     - REF0_STRIDE
     - RW
     - 0
     - L0 reference row pitch
   * - 0x060
     - REF1_BASE
     - RW
     - 0
     - L1 reference byte address
   * - 0x064
     - REF1_STRIDE
     - RW
     - 0
     - L1 reference row pitch
   * - 0x068
     - QP_BASE
     - RW
     - 0
     - QP map byte address, one byte per CTU
   * - 0x06C
     - QP_STRIDE
     - RW
     - 0
     - QP map row pitch in bytes
   * - 0x070
     - FIN_BASE
     - RW
     - 0
     - Motion field read for temporal predictors
   * - 0x074
     - FIN_STRIDE
     - RW
     - 0
     - Its row pitch in bytes
   * - 0x078
     - FOUT_BASE
     - RW
     - 0
     - Motion field written by this job
   * - 0x07C
     - FOUT_STRIDE
     - RW
     - 0
     - Its row pitch in bytes
   * - 0x080
     - TSCALE
     - RW
     - 0
     - [15:0] L0 and [31:16] L1 temporal scale factor, signed, 256 is 1.0
   * - 0x084
     - JOB_FME
     - RW
     - 0
     - [1:0] deciding metric of refinement and bi-prediction (0 SATD, 1 SAD), [15:8] residual clip level ahead of the Hadamard transform in 8-bit units, 0 for no clip
   * - 0x088
     - JOB_TILE
     - RW
     - 0
     - [6:0] first CTU column F, [23:16] number of CTU columns N, 0 for all columns from F to the picture's last (see Tiles)
   * - 0x0C0 to 0x108
     - SHADOW
     - RO
     - 0
     - The running job's copy of 0x040 to 0x088, at the same order and offset plus 0x80, zero when no job runs
   * - 0x200 to 0x2CC
     - LAMBDA[q]
     - RW, idle only
     - 0
     - Entry for QP q = (offset - 0x200) / 4, [15:0] unsigned lambda with 4 fraction bits
   * - 0x400 to 0x7FC
     - STEP[p][s]
     - RW, idle only
     - 0
     - Microcode, step s of program p at 0x400 + 64p + 8s (low word) and +4 (high word)

A write to LAMBDA or STEP is accepted only while the engine is idle (STATUS.busy
low) and the queue is empty. At any other time it is ignored and answered with
PSLVERR. A running job therefore always sees stable tables. Reads are allowed
at any time. The staging registers read back what was written, with undefined
bits as zero.

Interrupts
~~~~~~~~~~

Each INT_STATUS bit is set by its event and cleared by writing 1 to it. An
event sets its INT_STATUS bit, and its info register, at most two cycles after
it. When a write that clears a bit completes on the edge that sets the same
bit, the bit stays set. ``irq_o`` is a registered level, the OR of INT_STATUS
AND INT_ENABLE, and it changes on the same edge as the INT_STATUS or INT_ENABLE
bit that changes it.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Set when
   * - 0 done
     - A job has sent its last record and received its last write response
   * - 1 rejected
     - The job at the head of the queue fails validation
   * - 2 marked
     - A record with the marked flag set is accepted by the sink
   * - 3 write error
     - A write response is SLVERR or DECERR
   * - 4 overflow
     - A PUSH write finds the queue full
   * - 5 abort done
     - An ABORT write stops nothing, or the drain of the job it stopped ends (see Abort)
   * - 6 budget stop
     - A record with a budget-stop flag set in any lane is accepted by the sink

Jobs
----

Software writes the staging registers and then PUSH. If the queue holds fewer
than four jobs at the start of the cycle in which the PUSH access completes,
the staging set is appended to the queue. Otherwise the push is ignored,
answered with PSLVERR and INT_STATUS.overflow is set. A job that leaves the
queue in the same cycle does not make room for that push. The staging registers
keep their values after a push.

Jobs run one after another in push order. The head job of the queue is
validated, and a valid job becomes the running job once the engine is free:
its fields are copied into SHADOW, its program is copied out of the microcode
store, the line buffer is cleared and fetching starts. A rejected job sets
REJECT_INFO and INT_STATUS.rejected and is dropped, and the next job is
validated. A job ends when its last record has been accepted by the sink and
the last write response of its motion field has arrived, and its end sets
DONE_INFO and INT_STATUS.done.

Validation reads the job's 16 program words from the microcode store and then
applies the checks below. It runs while the job ahead is still running, and it
ends at most 22 cycles after the job reaches the head of the queue, plus one
cycle for each STEP read in that time. A job reaches the head on the edge that
completes its PUSH into an empty queue, and otherwise on the edge that starts
or rejects the job ahead of it. The job is started or rejected on the edge that
ends its validation, or on the second edge after the running job sets
INT_STATUS.done or abort-done, if that is later. The two-cycle gap lets an error
in a job's last write response reach ERR_ADDR and ERR_INFO before the next job
clears them.

Validation
~~~~~~~~~~

The checks below are applied in code order and the first one that fails gives
the reason code. ``bps`` is the bytes per sample (1 at 8 bits, 2 at 10 bits).
CTU columns are ceil(W/64), CTU rows ceil(H/64), block columns ceil(W/16) and
block rows ceil(H/16). F and N are the fields of JOB_TILE, and the tile's
width C is N, or CTU columns - F when N is 0.

.. list-table:: Reject reasons
   :header-rows: 1

   * - Code
     - Reason
     - Rejected when
   * - 1
     - size
     - Width or height is 0, not a multiple of 8, width above 8192 or height above 4352, or width above 4096 with JOB_TILE 0 (F and N both 0)
   * - 2
     - depth
     - 10-bit samples requested on the small build
   * - 3
     - alignment
     - A base or stride in use is not a multiple of 64 bytes (source, every enabled reference, QP map, field out, and field in when the temporal flag is set)
   * - 4
     - stride
     - Source or reference stride below W x bps, QP stride below the CTU columns, field-out stride (and field-in stride when the temporal flag is set) below 16 x block columns
   * - 5
     - references
     - Number of references 0, or above the build's lanes
   * - 6
     - range
     - Range x of 0 or above RX, range y of 0 or above RY
   * - 7
     - budget
     - Budget of 0
   * - 8
     - program
     - An illegal step word before the first last flag, or no last flag in 8 steps (see Microcode)
   * - 9
     - feature
     - AMP or bi-prediction enabled on a build without it, or bi-prediction with fewer than two references
   * - 10
     - metric
     - JOB_FME deciding metric of 2 or 3
   * - 11
     - tile empty
     - F at or above the CTU columns
   * - 12
     - tile past the picture
     - N not 0 and F + N above the CTU columns
   * - 13
     - tile too wide
     - C above 64, because the line buffer and the per-row state hold 4096 samples

For example, a picture of 7680x4320 (120 CTU columns) is rejected with code 1
when JOB_TILE is 0, and accepted as two jobs with F = 0, N = 60 and F = 60,
N = 0. F = 0 with N = 121 gives code 12, and F = 50 with N = 0 gives code 13.

Abort
~~~~~

An ABORT write carries a job tag. If a job is running, no abort is draining and
the tag equals the running job's tag, the write starts an abort of that job. If
no job is running, or the tag does not match, the write stops nothing:
ABORT_INFO is set to the tag with stopped clear and INT_STATUS.abort-done is set
on the edge that completes the write. A write to ABORT while an abort drains is
ignored and answered with PSLVERR. Every accepted ABORT write therefore raises
abort-done exactly once, and the tag in the write makes sure that an abort meant
for a job that has just ended cannot stop the next one. A job has ended on the
edge where its last record beat has been accepted and its last write response
has arrived (see Jobs), although STATUS can show it busy for two more cycles.
An ABORT write with its tag that completes on that edge or in those two cycles
therefore stops nothing, and the job completes normally. A write that completes
on the edge that starts a job finds no job running.

An abort drains the job as follows. From the second cycle after the ABORT write
completes, ARVALID and AWVALID do not rise for a new read or motion-field burst
of the job, and from the third cycle TVALID does not rise for a new record. When
the write completes on the edge after the one that started the job, each of
these takes effect a cycle later. Outstanding reads complete and their data is
dropped. The search and refinement stop. A record whose first beat has been
offered (TVALID high) before then is sent to its end, and so is the next record
if TVALID stays high between the two. Every motion-field burst whose address has
been issued completes with all its data beats. Once the last of these responses
has arrived and the search and refinement have stopped, the drain ends. Its end
sets ABORT_INFO with stopped set and INT_STATUS.abort-done, and the engine is
idle. STATUS shows the drain at most two cycles after the ABORT write. SHADOW
and the STATUS tag keep the aborted job's values until its drain ends, on the
edge that sets abort-done, so an ABORT write that completes on that edge is
refused too. No done interrupt is raised for an aborted job, and the queue is kept.

Job statistics and error capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CYCLES counts the rising clock edges after the edge that makes the job the
running job (STATUS.busy and SHADOW are set by it), up to and including the
edge that sets INT_STATUS.done for it. A job that completed on the edge after
its start would read 1. BUDGET_INFO counts the job's records accepted by the
sink with the budget-stop flag of lane 0 or lane 1 set. Both registers are
written together with DONE_INFO when a job completes. While a job runs they
still hold the figures of the previous completed job, and an aborted or
rejected job leaves them unchanged.

ERR_ADDR and ERR_INFO capture the first error response (SLVERR or DECERR) of
the running job. Both are cleared on the edge that starts a job, so while a job
runs they show its first error so far, and after it completes or is aborted
they keep it until the next job starts. For a read the captured beat is the
first R beat with an error response, and ERR_ADDR is the ARADDR of its burst
(the address of the half that failed, for a row split at 4 KB). For a write it
is the B response, and ERR_ADDR is the AWADDR of its burst. Responses that
arrive while an abort drains count. If an R and a B error response arrive in
the same cycle, the read is captured. Later errors of the same job change
neither register, but they still mark CTUs and set INT_STATUS as usual.

.. list-table:: ERR_INFO stream codes
   :header-rows: 1

   * - Code
     - Stream
   * - 0
     - Source picture
   * - 1
     - QP map
   * - 2
     - L0 strip
   * - 3
     - L1 strip
   * - 4
     - Motion field read
   * - 5
     - Motion field write

Tiles
-----

A job covers one tile of its picture, the CTU columns F to L = F + C - 1 of
every CTU row (see Validation for C). JOB_TILE at its reset value 0 selects
the whole picture, and a job that never writes it behaves as if tiles did not
exist. The picture limit is 8192x4352 in every build, but a tile is at most
64 CTU columns (4096 samples) wide, so a picture wider than 4096 takes at
least two jobs. Counters, CTU positions and the QP-map and field addressing
cover 128 CTU columns and 68 CTU rows.

The engine takes the tile's CTUs in raster order inside the tile, which is
HEVC's tile scan: row 0 from column F to L, then row 1, and so on. Every
position at the ports is a picture position. Records carry picture CTU
columns and raster indices, and the QP map, the source, the strips and the
motion field are addressed as for a whole-picture job. For example, the CTU
after (2, L) is (3, F).

A tile edge inside the picture (F above 0, or L below the last CTU column)
changes only spatial prediction, which stops there as HEVC requires. A left
CTU outside the tile and line-buffer entries outside the tile are unavailable,
and the line-buffer wait looks only at CTUs of the tile (see Predictors).
Apart from that, each CTU's results are those it would get in a job over the
whole picture. The search and refinement windows do not stop at the tile
edge: a CTU next to it searches its full range over reference samples of the
neighbouring tile, and samples are padded only at the picture's edges. The
tile's first and last CTU of each row fetch the extra strips this needs (see
Reads). Motion-field entries are read and written only at the tile's blocks,
block columns 4F to min(4L + 3, ceil(W/16) - 1).

Jobs on the tiles of one picture can run on different engines at the same
time and share every buffer, because each writes only its own field blocks.
The temporal predictors of a job read the field-in entries of its tile, so
those entries must have been written by jobs with the same tile. An engine
never waits for another engine. When software moves the split between two
frames, it must wait until every job of the earlier frame has ended
(INT_STATUS.done in every engine) before it pushes a job of the later frame.
Otherwise a job can read field entries that the other engine has not yet
written, and its temporal predictors are undefined. This is not checked.

Memory formats
--------------

A sample is one byte at 8 bits, and one little-endian 16-bit word at 10 bits,
of which bits 15:10 are ignored. Sample (x, y) of a picture lies at
``base + y * stride + x * bps``. The source and both references share the
job's width, height and depth.

The QP map holds one byte per CTU at ``qp_base + cy * qp_stride + cx``. A value
above 51 is used as 51.

The motion field holds one 16-byte entry per 16x16 block, ceil(W/16) entries
per row and ceil(H/16) rows, with the entry of block (bx, by) at
``base + by * stride + 16 * bx``. Only entries of blocks that hold picture
samples are read or written, so a buffer of ceil(H/16) x stride bytes is never
overrun.

.. list-table:: Motion-field entry (little-endian bytes)
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - L0 MV x, signed, quarter samples
   * - 2 to 3
     - L0 MV y
   * - 4 to 5
     - L1 MV x
   * - 6 to 7
     - L1 MV y
   * - 8
     - bit 0 L0 valid, bit 1 L1 valid, other bits zero
   * - 9 to 15
     - zero

AXI master
----------

Reads
~~~~~

Every read is an INCR burst at full bus width (ARSIZE 5 / 4), ARCACHE 0011,
ARPROT 000, and never crosses a 4 KB boundary. The read ID gives the stream:
0 for source and QP map, 1 for L0 strips, 2 for L1 strips and 3 for the motion
field. At most 64 read bursts are outstanding. A burst is issued only when the
place its data lands in is free, which lets RREADY stay high (see Reset).
Responses of one ID return in order, and responses of different IDs may be
interleaved beat by beat. The order in which bursts are issued is not specified
and tests must not depend on it.

A row read covers ``n`` samples from column ``x0`` and is
``roundup(n * bps, bus bytes)`` bytes long from the address of sample
``(x0, y)``. The extra bytes of the last beat lie inside the row pitch, because
strides are multiples of 64 bytes. A row that would cross a 4 KB boundary, which
can only happen for a 128-byte row at 10 bits, is issued as two bursts split at
the boundary, and the two are reserved and issued together.

For CTU (cx, cy) the block reads:

.. list-table:: Reads per CTU
   :header-rows: 1

   * - Stream
     - What
     - Rows
   * - Source
     - Columns 64cx to min(64cx+63, W-1)
     - Picture rows 64cy to min(64cy+63, H-1)
   * - QP map
     - The bus-aligned beat holding byte cx of QP row cy
     - One
   * - Motion field in (temporal flag set)
     - Entries 4cx to min(4cx+3, ceil(W/16)-1)
     - Block rows 4cy+1 to min(4cy+3, ceil(H/16)-1)
   * - Strip s of each enabled lane
     - Columns 64s to min(64s+63, W-1)
     - Picture rows 64cy-RY-3 to 64cy+63+RY+4 that lie inside the picture

The strip fetched for CTU cx is s = cx + RX/64, the right edge of its search
window. The first CTU of a tile row also fetches strips F - RX/64 - 1 to
F + RX/64 - 1, and the last CTU of a tile row also fetches strip L + RX/64 + 1,
which together cover the refinement windows of the row's CTUs (strips
cx - RX/64 - 1 to cx + RX/64 + 1). Only strips 0 to CTU columns - 1 are
fetched, so with the whole-picture tile the first CTU of a row fetches strips
0 to RX/64 - 1 and the last CTU nothing extra. Samples outside the picture are
never read, and every CTU away from the tile's first and last column therefore
reads exactly one strip of 2RY+71 rows (199) per lane, which is what we count
as one strip.

For example, a 7680-wide picture split into tiles of 60 CTU columns in the
large build: the left tile's first CTU of a row fetches strips 0 to 2 and its
last CTU (column 59) strips 61 and 62, and the right tile's first CTU (column
60) fetches strips 57 to 62. Each tile reads 63 strips per lane per CTU row.

A CTU's refinement starts only when every strip of its refinement window that
lies inside the picture has landed. A strip is written into a ring slot only
when no CTU still being searched or refined reads the strip in that slot. At a
picture edge the strips beyond the edge take no slot, so the rings of every
build hold a row change. At a tile edge inside the picture they do take slots,
and in the large and small builds the first fetch of a tile row then waits
until the previous row's last CTU frees its slots. The tile build's rings take
this change without waiting for a tile that has one edge on the picture's edge,
such as either tile of a split in two. A tile with both edges inside the
picture needs up to 14 full-precision and 10 H slots at the change, so it waits
in every build. The wait changes timing only, never a result.

Writes
~~~~~~

Each CTU writes its motion-field entries as one burst per block row 4cy to
min(4cy+3, ceil(H/16)-1), at ``fout_base + by * fout_stride + 64cx``, covering
entries 4cx to min(4cx+3, ceil(W/16)-1). The burst is INCR at full width with
AWID 0, AWCACHE 0011, AWPROT 000, and WSTRB covers exactly the entry bytes (at
256 bits a single trailing entry fills the low half of its beat). SLVERR or DECERR on B
sets INT_STATUS.write-error, and the job continues. The order of motion-field
bursts relative to records is not specified.

Read errors
~~~~~~~~~~~

A read response of SLVERR or DECERR marks the CTUs that use its data.

* A source or QP error marks that CTU.
* A motion-field error marks that CTU.
* A strip error marks every CTU whose refinement window contains the strip,
  that is strips cx - RX/64 - 1 to cx + RX/64 + 1 of any enabled lane.

The refinement window is used whether or not refinement is enabled, so a
CTU's mark does not depend on the job's refinement flag. A CTU's mark is
settled from all these strips before the next CTU picks its predictors, because
every strip of the window has landed by then. A marked CTU reports no result
(see Record), writes motion-field entries with zero MVs and clear valid bits,
and its results are unavailable to every predictor. Marks clear as the bad
strip leaves the window, so later CTUs recover, and the job continues.

Integer search
--------------

The search runs per lane over five search units in the order D, Q0, Q1, Q2,
Q3. Quarter Qk (qx = k mod 2, qy = k div 2) covers the 32x32 samples at
(64cx + 32qx, 64cy + 32qy). D is the whole CTU decimated 2:1 in both
directions. All samples are truncated to their top 5 bits before the search:
``t(s) = s >> 3`` at 8 bits and ``s >> 5`` at 10 bits.

For a candidate MV (mx, my) in integer samples, the unit compares these
32x32 blocks, with i the column and j the row, both 0 to 31:

* Qk: source S(64cx + 32qx + i, 64cy + 32qy + j) against reference
  R(64cx + 32qx + mx + i, 64cy + 32qy + my + j).
* D: source S(64cx + 2i, 64cy + 2j) against reference
  R(64cx + mx + 2i, 64cy + my + 2j).

S and R read outside the picture return the nearest edge sample, that is the
sample at (clamp(x, 0, W-1), clamp(y, 0, H-1)), exactly as a decoder pads its
reference. A tile edge inside the picture is not padded: samples of the
neighbouring tile are read as they are.

Microcode
~~~~~~~~~

A program is a list of up to 8 steps, each a 64-bit word written as two APB
words.

.. list-table:: Step word, low word
   :header-rows: 1

   * - Bits
     - Field
     - Legal values
   * - 2:0
     - start source
     - 0 zero, 1 spatial, 2 temporal, 3 MVP, 4 prior best (not in step 1)
   * - 3
     - last step
     - 0 or 1
   * - 5:4
     - rate
     - 1 or 2
   * - 7:6
     - reserved
     - ignored
   * - 15:8
     - start offset x, signed
     - any
   * - 23:16
     - start offset y, signed
     - any
   * - 31:24
     - reserved
     - ignored

.. list-table:: Step word, high word
   :header-rows: 1

   * - Bits
     - Field
     - Legal values
   * - 7:0
     - half-width hw
     - 0 to RX
   * - 15:8
     - half-height hh
     - 0 to RY
   * - 23:16
     - corner c
     - 0 to min(hw, hh)
   * - 31:24
     - reserved
     - ignored

The reset value of a step word has rate 0 and is illegal, so a job whose
program was never written is rejected. Steps after the first last flag are not
checked, and the step that carries the first last flag is checked. Reasons 3
and 4 check only the references that the build has, so a second reference on
the small build is rejected with reason 5.

Start points
~~~~~~~~~~~~

Each unit has three predictors in quarter samples, fixed when the CTU's search
starts (see Predictors): spatial, temporal and MVP. A predictor p is turned
into integer samples as ``(p + 2) >>> 2``. The base point of a step is zero,
the unit's spatial, temporal or MVP predictor, or, for prior best, the integer
MV of the best candidate of the unit's 2Nx2N PU (32x32 for a quarter, 64x64 for
D) over all earlier steps. The start point is the base plus the step's offset,
clamped into the job's range [-range_x, range_x - 1] x [-range_y, range_y - 1]
to the nearest point of the same parity in each axis:

* below the range: ``lo`` if ``lo - v`` is even, otherwise ``lo + 1``;
* above the range: ``hi`` if ``v - hi`` is even, otherwise ``hi - 1``.

For example, with range x 128 a temporal base of -140 with offsets 0 and 1
starts at -128 and -127, so the four-offset scheme keeps its four lattice
phases at the edge. With a range of 1 (points -1 and 0) the clamp is exact.

Hexagon and lattice
~~~~~~~~~~~~~~~~~~~

The lattice step g is the rate for the quarters and always 2 for D, because D's
samples are decimated. The window of a step around start point (sx, sy) holds
the points (sx + dx, sy + dy) with dy a multiple of g and |dy| <= hh, and in
each row dx a multiple of g with
``|dx| <= hw - max(0, c - (hh - |dy|))``. A corner of 0 gives a rectangle, and a
corner equal to the half-height gives 45-degree corners when hw >= hh. Points
outside the job's range are skipped and never evaluated. The start point is
always a visited point, so every unit pass visits at least one candidate.

The visiting order is a snake. Rows that hold at least one point inside the
range are taken from the top (smallest dy), and numbered 0, 1, 2 and so on in
that order. Even-numbered rows are walked left to right and odd-numbered rows
right to left. A program runs step-major: step 1 over D, Q0, Q1, Q2 and Q3,
then step 2 over the same units, until the step with the last flag.

Cycle accounting
~~~~~~~~~~~~~~~~

The budget and the search-cycle fields of the record count each lane's search
of a CTU with the costs below. Transposition and everything outside the search
are not counted. P is the cycles per evaluated candidate (1 / 4).

.. list-table:: Cycle costs
   :header-rows: 1

   * - Event
     - Cycles
   * - Step gap, at the start of every step including the first
     - 4
   * - Reload of the array at the first candidate of a unit pass
     - 32
   * - Evaluation of a candidate
     - P
   * - Skipped shift between two consecutive candidates a and b of a pass
     - ``ceil(|bx-ax|/2) + ceil(|by-ay|/2) - 1``

The array shifts by at most two samples in one direction per cycle, and the
last shift of a move is overlapped with the evaluation, so a move to the next
point in the same row or to the next row straight below costs nothing extra.
For example, a rate-2 row walk costs P per candidate, and the step from the
right end of a row at dx = 10 to the right end of the next row at dx = 12
costs one skipped shift.

Budget stop and drain
~~~~~~~~~~~~~~~~~~~~~

Let T be the cycle count when a candidate's evaluation ends, with every earlier
event counted. A candidate is visited only if T is at most the job's budget.
At the first candidate that would end past the budget the lane stops, and that
candidate and all later ones are not visited. The lane's search-cycle count is
T of the last visited candidate (zero when none was visited), and its
budget-stop flag is set when a
candidate was dropped in this way.

After a stop, every unit that has no visited candidate gets the start point of
its step-1 pass evaluated, in unit order. These drain candidates are costed and
tracked like any other but are not counted in the search cycles. Every PU
therefore reports a visited candidate.

With an always-ready sink and read latency of at most 64 cycles, the last beat
of every record is accepted no more than budget + drain bound cycles after the
last beat of the previous record of the same job, and the first record of a job
no more than twice that after the job starts. The testbench asserts this for
every record of a test that runs under these conditions.

The bound holds for every job, and the budget does not shorten the whole of a
CTU. Refinement takes a fixed time per CTU and lane whatever the budget (2,949
cycles with bi-prediction in the large build and 9,365 in the small one, as the
unit interfaces note gives), so with a small budget it sets the record spacing.
Two kinds of job wait longer. In a picture or tile less than five CTU columns
wide, the search of a CTU waits for the line-buffer writes of the CTUs above
(see Predictors), which come after their refinement. A tile with both edges
inside the picture waits for ring slots at every tile-row change (see Reads),
and then fetches the strips of its windows before it can search. In a
one-column tile that is every CTU, and this is the job that sets the bound. The
bound is the largest record spacing less the budget that we measured on it,
plus at least 5% and rounded up to a multiple of 256 cycles:

.. list-table:: Record spacing less the budget, one-column tile inside the picture
   :header-rows: 1

   * - Build
     - Measured
     - Drain bound
     - Measured by
   * - Small
     - 13,655
     - 14,592
     - ``top_drain_bound``, ``top_drain_period``
   * - Large
     - 14,449
     - 15,360
     - ``top_drain_bound_large``, ``top_drain_period_large``
   * - Tile
     - 11,492
     - 12,288
     - ``top_drain_bound_tile``

The tests run a long search program with refinement, two 10-bit references
and bi-prediction in the large and tile builds, read latency 64 and budgets
from 1 to above the program's need. The spacing less the budget changes little
while the budget stops the search, and falls once the budget passes the
program's need.

The largest budget with which every record after a job's first arrives within
the CTU period is the period less the drain bound. This is below zero in every
build, 12,549 - 14,592 for 1080p60 in the small build and 3,137 - 15,360 for
4K60 in the large build (3,137 - 12,288 in the tile build), so no budget
guarantees either rate for every job. In particular the rule does not hold
either rate with the two-step program of the throughput figures, which needs
1,282 search cycles per CTU and lane in the large build and 4,024 in the small
one. With a budget of one cycle we measured these spacings
(``top_drain_period`` and ``top_drain_period_large``, listed as known issues):

.. list-table:: Largest record spacing with a budget of 1
   :header-rows: 1

   * - Job
     - Large
     - Small
   * - One-column tile inside the picture
     - 14,450
     - 13,656
   * - Picture two CTU columns wide
     - 4,328
     - 10,579
   * - Picture ten CTU columns wide
     - 2,962
     - 9,366
   * - CTU period
     - 3,137
     - 12,549

The picture ten CTU columns wide stays within the period in both builds, but
the rule does not promise it. Even with a budget above the two-step program's
need, the 3840-wide picture of the throughput figures spaces its records up to
3,199 cycles apart in the large build (``top_measure_latency_bi_large`` at read
latency 64), although it takes 3,026 cycles per CTU on average.

Predictors
~~~~~~~~~~

Each unit u of each lane l has three predictors, chosen when the lane starts
the CTU's search and never changed during it. They come only from outside the
current CTU.

Left
   The integer result (integer best MV times 4) of the left CTU, same lane:
   its 64x64 PU for D, its Q1 32x32 PU for Q0 and Q1, and its Q3 32x32 PU for
   Q2 and Q3. Available when cx > F (the left CTU is in the tile) and the left
   CTU is not marked.

Above
   The line-buffer entry of lane l in the block row just above the CTU, at
   block column 4cx+1 for Q0 and Q2, 4cx+3 for Q1 and Q3, and for D 4cx+4 when
   cx+1 is a CTU column of the tile, otherwise 4cx+3. Available when cy > 0,
   the column is below ceil(W/16) and the entry is valid.

Temporal
   With the temporal flag set, the motion-field entry at block (4cx+2, 4cy+2)
   for D and (4cx+2qx+1, 4cy+2qy+1) for Qk, if that block is inside
   ceil(W/16) x ceil(H/16) and its lane-l valid bit is set. Each component v is
   scaled as ``(v * f + 128) >>> 8`` with f the lane's signed TSCALE factor, and
   clamped to [-2048, 2047].

The MVP is the first available of left, above and temporal, otherwise zero.
The spatial predictor is left if available, otherwise above, otherwise zero.
The temporal predictor is the scaled temporal entry if available, otherwise
zero.

The line buffer holds per lane the final MV of the 16x16 2Nx2N PU of each block
of the tile in the bottom block row of the last CTU written above it, with a
valid bit. It has 256 entries per lane, indexed from block column 4F. A CTU
writes its four entries (fewer at the right picture edge) when its results are
final. The entries are valid when the lane is enabled and the CTU is not
marked. All valid bits are cleared at job start. The search of CTU (cx, cy)
with cy > 0 starts only after the line-buffer writes of CTUs (cx, cy-1) and, if
cx+1 is a column of the tile, (cx+1, cy-1). In a tile five or more CTUs wide
this never stalls.

Costs and trackers
~~~~~~~~~~~~~~~~~~

The IME SAD of a PU is the sum of |t(S) - t(R)| over the PU's samples in the
unit, times 8 for a quarter and times 32 for D, so it is in 8-bit sample units
at either depth. The MVD is ``4 * mv - mvp`` in quarter samples, and its
estimated length is the signed Exp-Golomb length summed over both components:
``2 * floor(log2(u)) + 1`` with ``u = 2v`` for v > 0 and ``u = 1 - 2v``
otherwise. The cost is

``cost = distortion + ((lambda * bits + 8) >> 4)``

with lambda the table entry for the CTU's QP. Each PU of each lane keeps the
candidate with the least (cost, |mvd.x| + |mvd.y|, mv.y, mv.x), compared in
that order with signed MVs. Every candidate of a unit pass, drain candidates
included, updates every PU of that unit.

Refinement
----------

With the refinement flag set, each lane refines every 2Nx2N PU and, for each CU
of 16x16 and above, both PUs of the split with the least summed integer cost
(ties to the lower PU index). Only the splits that the job enables compete, so
without AMP the choice is between 2NxN and Nx2N. The PUs of D are refined at
full resolution on their rectangles of the 64x64 CU. A PU is evaluated at 9 half-sample positions (the
integer best and its 8 neighbours at +-2 quarter samples) and then at the 8
quarter-sample neighbours of the half-sample winner, interpolated with the HEVC
8-tap luma filter and its 14-bit intermediate precision from the full-precision
reference. Positions outside [-4 range_x, 4 range_x - 4] x
[-4 range_y, 4 range_y - 4] are not eligible. Each position gets the
full-precision SAD and the 8x8 Hadamard SATD (4x4 for PUs with a side of 4 or
12), normalized per block as in HM. Both are summed over the PU and then
shifted right by bit depth minus 8, so they are in 8-bit units. The cost is the
deciding metric of JOB_FME (SATD by default, or SAD) plus the lambda term
against the unit's MVP, the same tracker order picks the winner, and the entry
reports the winner's SAD, SATD and cost.

The prediction of a position is the uni-directional HEVC prediction at sample
precision, and the residual is the source minus that prediction. With a clip
level L in JOB_FME, each residual sample is clamped to [-L', L'] ahead of the
Hadamard transform, with L' = L at 8 bits and L' = 4L at 10 bits. The SAD is
taken from the residual before the clamp. The clip is there because a
Hadamard transform spreads a single impulse pixel over all 64 coefficients of
its block, and with the impulse noise of low-light sensors an SATD decision
without it lands a quarter sample off far more often. The reported SATD is
always the clamped one, so every reported cost is SAD or SATD plus the lambda
term.

PUs not refined keep their integer result with SATD marked not computed. A
refined entry has its refined and SATD-valid flags set, and the final MVs of
refined 16x16 PUs are the ones written to the line buffer and the motion
field.

Bi-prediction
-------------

In the large build, a job with the bi-prediction flag (which validation allows
only with two references) gets one bi-prediction entry for each of the 85
2Nx2N PUs of every CTU. The entry pairs the final MV of the PU in lane 0 with
its final MV in lane 1, which are the refined MVs when refinement is on and 4
times the integer best otherwise.

Each lane predicts the PU at its final MV as a decoder does: the 14-bit
intermediate samples predSamplesLX of the HEVC 8-tap luma interpolation, with
an integer position shifted up by 14 minus the bit depth, read from the
edge-padded reference. The two are combined with the default weighted sample
prediction, ``Clip3(0, 2^bd - 1, (p0 + p1 + 2^(14 - bd)) >> (15 - bd))``, which
is bit-exact with a decoder at 8 and 10 bits. The SAD and the 8x8 Hadamard SATD
of this prediction against the source are formed exactly as in refinement (the
same clip level, per-block normalization and shift to 8-bit units). The cost is

``cost = metric + ((lambda * (bits0 + bits1) + 8) >> 4)``

where the metric is the SATD or the SAD as JOB_FME selects, and bits0 and bits1
are the MVD lengths of the two final MVs, each against the MVP of the PU's unit
in its own lane.

The entry carries no result (valid clear) when the job has no bi-prediction
flag, which includes every one-reference job and the small build, and when the
CTU is marked. A mark set by a read error on either lane's data marks the
whole CTU.

Refinement of both lanes hands its final predictions to tme_bi as a stream of
8x8 blocks, four blocks per beat in the large build. The blocks come in entry
order (0 to 84), and inside an entry in raster order, so a CTU is 256 blocks or
64 beats per lane. Each block carries its entry number, first-block and
last-block flags, the lane's final MV and MVD length for that PU, the 64
intermediate samples of the lane and the 64 source samples. tme_bi takes a beat
only when both lanes offer one, so the two streams stay paired even when one
lane reaches the end of its refinement first, and no CTU-sized prediction
buffer is needed. An abort stops both streams and tme_bi with the rest of the
job.

Record
------

Each CTU of the job produces one AXI4-Stream packet of RecordBeats 128-bit
beats, in tile-scan order, with TLAST on the last beat. Beats 0 to 2 are the header, then
come the PU entries of lane 0 and lane 1 (large build) in PU order, then in
the large build one bi-prediction entry per 2Nx2N PU.

.. list-table:: Header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - CTU column cx in the picture, 0 to 127
   * - 15:8
     - CTU row cy, 0 to 67
   * - 31:16
     - Job tag
   * - 37:32
     - QP used (after the clamp to 51)
   * - 55:40
     - Lambda used
   * - 56
     - Marked
   * - 57
     - Last CTU of its row in the tile (cx = L)
   * - 58
     - Last CTU of the job (cx = L in the last CTU row)
   * - 59
     - Source or QP read error
   * - 60
     - Strip read error in the refinement window
   * - 61
     - Motion-field read error
   * - 62
     - Refinement ran (the job's refinement flag)
   * - 63
     - Temporal flag of the job
   * - 64
     - Budget stop, lane 0
   * - 65
     - Budget stop, lane 1
   * - 67:66
     - Number of references of the job
   * - 68
     - Deciding metric is SAD (JOB_FME metric 1)
   * - 69
     - Bi-prediction flag of the job
   * - 91:72
     - Search cycles, lane 0
   * - 111:92
     - Search cycles, lane 1
   * - 127:112
     - CTU raster index in the picture, cy x CTU columns + cx

Beat 1 holds the MVPs of lane 0 and beat 2 those of lane 1, for unit u (D=0,
Q0=1 to Q3=4) x in bits [24u+11:24u] and y in [24u+23:24u+12], signed quarter
samples. Bits 127:120 are zero. All other bits are zero. In a marked CTU only
the position, tag, flags, job fields and raster index of beat 0 are set, and
QP, lambda, budget-stop, search cycles and beats 1 and 2 are zero. Beat 2 and the lane-1
budget-stop and search-cycle fields are zero when lane 1 is not enabled.

.. list-table:: PU entry
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - MV x, signed quarter samples
   * - 31:16
     - MV y
   * - 55:32
     - SAD, 8-bit units
   * - 79:56
     - SATD, 8-bit units
   * - 107:80
     - Cost
   * - 108
     - Valid
   * - 109
     - Inside: the PU's whole CU lies inside the picture
   * - 110
     - Refined
   * - 111
     - SATD valid
   * - 120:112
     - PU index within the lane
   * - 127:121
     - Zero

Without refinement an entry gives MV = 4 x the integer best, the IME SAD, SATD
0, the IME cost, valid set, refined and SATD-valid clear. An entry that carries
no result (marked CTU, or a lane or feature the job does not enable) is zero
except for its PU index and the inside flag.

.. list-table:: Bi-prediction entry
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - L0 MV x, signed quarter samples
   * - 23:12
     - L0 MV y
   * - 35:24
     - L1 MV x
   * - 47:36
     - L1 MV y
   * - 67:48
     - SAD, 8-bit units
   * - 91:68
     - SATD, 8-bit units
   * - 114:92
     - Cost
   * - 115
     - Valid
   * - 116
     - Inside: the PU's CU lies inside the picture
   * - 117
     - Refined: the job's refinement flag, with valid
   * - 118
     - SATD valid, equal to valid
   * - 127:119
     - PU index of the 2Nx2N PU within the lane

PU order
~~~~~~~~

Lane entries are numbered by PU index. Indices 0 to 12 / 0 to 4 are the D
unit's PUs, then come the PUs of Q0, Q1, Q2 and Q3, 81 / 41 each. A unit's list
is built from CU lists with PU rectangles (x, y, w, h) relative to the CU of
side n:

.. list-table:: PUs of one CU of side n
   :header-rows: 1

   * - Position
     - Shape
     - Rectangle
   * - 0
     - 2Nx2N
     - (0, 0, n, n)
   * - 1, 2
     - 2NxN top, bottom
     - (0, 0, n, n/2), (0, n/2, n, n/2)
   * - 3, 4
     - Nx2N left, right
     - (0, 0, n/2, n), (n/2, 0, n/2, n)
   * - 5, 6
     - 2NxnU top, bottom (AMP)
     - (0, 0, n, n/4), (0, n/4, n, 3n/4)
   * - 7, 8
     - 2NxnD top, bottom (AMP)
     - (0, 0, n, 3n/4), (0, 3n/4, n, n/4)
   * - 9, 10
     - nLx2N left, right (AMP)
     - (0, 0, n/4, n), (n/4, 0, 3n/4, n)
   * - 11, 12
     - nRx2N left, right (AMP)
     - (0, 0, 3n/4, n), (3n/4, 0, n/4, n)

The small build uses positions 0 to 4 only, and the large build all 13, for
CUs of 64, 32 and 16. CUs of 8 have their 2Nx2N PU only. A quarter's list is
its 32x32 CU, then its four 16x16 CUs in z-order, then its sixteen 8x8 CUs in
z-order. The z-order position k of a CU of side m in a square of side 2m or 4m
has x = m (k0 + 2 k2) and y = m (k1 + 2 k3), where k0 to k3 are the bits of k.
The D unit's list is the 64x64 CU, which in the decimated unit uses the same
rectangles as the 32x32 CU of a quarter.

.. list-table:: PU index ranges per lane
   :header-rows: 1

   * - Unit
     - Large
     - Small
   * - D (64x64 CU)
     - 0 to 12
     - 0 to 4
   * - Qk 32x32 CU
     - 13 + 81k to 25 + 81k
     - 5 + 41k to 9 + 41k
   * - Qk 16x16 CU c
     - 26 + 81k + 13c to 38 + 81k + 13c
     - 10 + 41k + 5c to 14 + 41k + 5c
   * - Qk 8x8 CU c
     - 78 + 81k + c
     - 30 + 41k + c

The lane-l entry of PU p is beat 3 + l x PusPerLane + p. In the large build
the bi-prediction entries follow at beat 677: entry 0 is D's 2Nx2N (PU 0), and
for quarter k entries 1 + 21k (its 32x32), 2 + 21k to 5 + 21k (its 16x16 CUs)
and 6 + 21k to 21 + 21k (its 8x8 CUs). A bi-prediction entry's PU index is the
lane PU index of its 2Nx2N PU.

The motion-field entry of block (4cx + bx, 4cy + by) takes, per lane, the
final MV of the 16x16 2Nx2N PU covering it. Its valid bit is set when the lane
is enabled and the CTU is not marked, and the MV is zero otherwise.

Where requests meet
-------------------

* A PUSH and the start of a job in one cycle: the queue count at the start of
  the cycle decides whether the queue is full.
* A LAMBDA or STEP write and a PUSH: once the PUSH completes the queue is not
  empty, and later table writes are refused until the engine is idle with an
  empty queue.
* An ABORT write and the end of the job it names in one cycle: the job
  completes and the abort stops nothing.
* An R error response and a B error response in one cycle: ERR_ADDR and
  ERR_INFO capture the read.
* A job's field-in and field-out buffers must not overlap. If they do, the
  temporal predictors read are undefined, and this is not checked.
* Read responses and the stream sink never block each other: reads land in
  reserved space, and a stalled sink only stops the pipeline behind it.

Two-engine block tme_tile2
--------------------------

tme_tile2 holds two tile-build engines and nothing that changes their
behaviour. It is meant for a picture split into two tiles, one per engine, for
example 7680x4320 at 30 frames/s as two tiles of 60 CTU columns. Each engine
has its own AXI4 master and record stream and is programmed through its own
window of one APB slave, and every rule of this document applies to each
engine on its own. Its engines are ``tme_top_tile``, so the bus ports take
the large build's types, and the block has two type parameters, ``apb_req_t``
(``apb_tile2_req_t`` by default, with 13 address bits) and ``apb_rsp_t``.

.. list-table:: tme_tile2 ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - clk_i
     - in
     - logic
     - Clock of both engines
   * - rst_ni
     - in
     - logic
     - Active-low asynchronous reset of both engines
   * - apb_req_i
     - in
     - apb_tile2_req_t
     - APB4 request as for tme_top, with paddr[12:0]
   * - apb_rsp_o
     - out
     - apb_rsp_t
     - APB4 response of the selected engine
   * - axi_req_o[e]
     - out
     - axi256_req_t
     - AXI4 master of engine e (0 or 1)
   * - axi_rsp_i[e]
     - in
     - axi256_rsp_t
     - AXI4 responses to engine e
   * - rec_req_o[e]
     - out
     - rec_req_t
     - Record stream of engine e
   * - rec_rsp_i[e]
     - in
     - rec_rsp_t
     - TREADY of engine e's stream
   * - irq_o
     - out
     - logic
     - OR of the two engines' interrupt outputs

.. list-table:: tme_tile2 address map
   :header-rows: 1

   * - Offset
     - Window
   * - 0x0000 to 0x0FFF
     - Engine 0, register at paddr[11:0] of the register map
   * - 0x1000 to 0x1FFF
     - Engine 1, register at paddr[11:0] of the register map

Address bit 12 selects the engine for the whole transfer. The selected engine
sees PSEL, the other sees it low, and both get paddr[11:0], PENABLE, PWRITE,
PWDATA, PSTRB and PPROT. PREADY, PRDATA and PSLVERR come from the selected
engine, so an access behaves exactly as on tme_top: no wait states, and an
unmapped offset inside a window reads zero and answers with PSLVERR. Every
13-bit address lies in one of the two windows. An access to one window,
including one answered with PSLVERR, never changes the other engine. ``irq_o``
is the OR of the two engines' ``irq_o`` with no register between, and
software finds the source in the INT_STATUS of each window.

Software writes the job fields in both windows, JOB_TILE in each, and PUSH in
each. For 7680x4320, engine 0 takes F = 0 and N = 60 (JOB_TILE 0x003C0000) and
engine 1 F = 60 and N = 0 (JOB_TILE 0x0000003C), with the same source,
references, QP map and field buffers. The records of both streams carry
picture positions, so a sink can merge them by position.

The engines run independently. Neither waits for the other, at a job start, a
tile-row change or a job end, and each has its own queue, status, statistics
and error capture. A rejected job, a read or write error, or an abort in one
engine leaves the other's jobs running as before, and the two jobs of a frame
can end in either order. When the split moves between frames, the rule of
Tiles applies: software pushes a job of the new split only after both engines
have reported done for every job of the earlier frame.

``rst_ni`` resets both engines in the same event, each as Reset describes. The
rule on a reset in mid-traffic applies to both AXI ports and both stream
sinks, and the first APB access after ``rst_ni`` rises is served normally in
either window.
