// Testbench types, memory layout, content and the reference model's DPI
package tme_tb_pkg;
  import tme_pkg::*;

  // Memory image shared with the reference model
  import "DPI-C" function void tb_mem_init(int unsigned bytes);
  import "DPI-C" function void tb_mem_write8(
    int unsigned addr,
    int unsigned value
  );
  import "DPI-C" function int unsigned tb_mem_read8(int unsigned addr);
  import "DPI-C" function void tb_mem_write64(
    int unsigned addr,
    longint unsigned value
  );
  import "DPI-C" function longint unsigned tb_mem_read64(int unsigned addr);
  import "DPI-C" function int unsigned tb_mem_size();

  // Reference model
  import "DPI-C" function void tme_model_init(int large_build);
  import "DPI-C" function void tme_model_reset();
  import "DPI-C" function void tme_model_build_refinement(int built);
  import "DPI-C" function void tme_model_build_bi(int built);
  import "DPI-C" function void tme_model_apb_write(
    int unsigned offset,
    int unsigned value
  );
  import "DPI-C" function void tme_model_apb_refused();
  import "DPI-C" function int tme_model_queue_count();
  import "DPI-C" function void tme_model_error_range(
    int unsigned lo,
    int unsigned hi
  );
  import "DPI-C" function void tme_model_error_clear();
  import "DPI-C" function int tme_model_read_error(
    int unsigned addr,
    int unsigned bytes
  );
  import "DPI-C" function int tme_model_run();
  import "DPI-C" function int tme_model_record_beats();
  import "DPI-C" function void tme_model_beat(
    int record,
    int beat,
    output bit [127:0] data
  );
  import "DPI-C" function int tme_model_field_byte(int unsigned addr);
  import "DPI-C" function int tme_model_search_cycles(
    int record,
    int lane
  );
  import "DPI-C" function int tme_model_budget_stop(
    int record,
    int lane
  );
  import "DPI-C" function int tme_model_marked(int record);
  import "DPI-C" function int tme_model_marked_count();
  import "DPI-C" function int tme_model_budget_count();
  import "DPI-C" function int tme_model_job_tag();
  import "DPI-C" function int tme_model_refine_trace(
    int record,
    int lane,
    int pu,
    output int int_x,
    output int int_y,
    output int half_x,
    output int half_y
  );
  import "DPI-C" function int tme_model_refine_cost(
    int record,
    int lane,
    int pu,
    int qx,
    int qy,
    output int unsigned metric,
    output int unsigned cost
  );

  // Register map
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegBuild = 'h004;
  localparam int unsigned RegStatus = 'h008;
  localparam int unsigned RegAbort = 'h00C;
  localparam int unsigned RegIntStatus = 'h010;
  localparam int unsigned RegIntEnable = 'h014;
  localparam int unsigned RegDoneInfo = 'h018;
  localparam int unsigned RegRejectInfo = 'h01C;
  localparam int unsigned RegAbortInfo = 'h020;
  localparam int unsigned RegPush = 'h024;
  localparam int unsigned RegCycles = 'h028;
  localparam int unsigned RegBudgetInfo = 'h02C;
  localparam int unsigned RegErrAddr = 'h030;
  localparam int unsigned RegErrInfo = 'h034;
  localparam int unsigned RegJobSize = 'h040;
  localparam int unsigned RegJobCtrl = 'h044;
  localparam int unsigned RegJobRange = 'h048;
  localparam int unsigned RegJobBudget = 'h04C;
  localparam int unsigned RegSrcBase = 'h050;
  localparam int unsigned RegSrcStride = 'h054;
  localparam int unsigned RegRef0Base = 'h058;
  localparam int unsigned RegRef0Stride = 'h05C;
  localparam int unsigned RegRef1Base = 'h060;
  localparam int unsigned RegRef1Stride = 'h064;
  localparam int unsigned RegQpBase = 'h068;
  localparam int unsigned RegQpStride = 'h06C;
  localparam int unsigned RegFinBase = 'h070;
  localparam int unsigned RegFinStride = 'h074;
  localparam int unsigned RegFoutBase = 'h078;
  localparam int unsigned RegFoutStride = 'h07C;
  localparam int unsigned RegTscale = 'h080;
  localparam int unsigned RegFme = 'h084;
  localparam int unsigned RegJobTile = 'h088;
  localparam int unsigned RegShadow = 'h0C0;
  localparam int unsigned RegLambda = 'h200;
  localparam int unsigned RegStep = 'h400;

  localparam int unsigned IdValue = 32'h544D_4530;

  // Interrupt bits
  localparam int unsigned IntDone = 0;
  localparam int unsigned IntRejected = 1;
  localparam int unsigned IntMarked = 2;
  localparam int unsigned IntWriteError = 3;
  localparam int unsigned IntOverflow = 4;
  localparam int unsigned IntAbortDone = 5;
  localparam int unsigned IntBudgetStop = 6;

  localparam int unsigned MaxQp = 51;
  localparam int unsigned FieldEntryBytes = 16;

  // Build under test; the tile build and the two-engine block are the large build with more
  // ring slots
`ifdef TME_BUILD_LARGE
  localparam tme_cfg_t TbCfg = TmeCfgLarge;
`elsif TME_BUILD_TILE
  localparam tme_cfg_t TbCfg = TmeCfgTile;
`elsif TME_BUILD_TILE2
  localparam tme_cfg_t TbCfg = TmeCfgTile;
`else
  localparam tme_cfg_t TbCfg = TmeCfgSmall;
`endif

  localparam int unsigned BusBytes = TbCfg.AxiDataBits / 8;
  localparam int unsigned MemBytes = 64 * 1024 * 1024;

  // Seeded generator for bulk data, cheaper than randomize()
  class tme_rng;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed};
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[47:16];
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(below(int'(hi - lo + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // One microcode step
  class tme_step;
    int unsigned src;
    bit last;
    int unsigned rate;
    int off_x;
    int off_y;
    int unsigned half_w;
    int unsigned half_h;
    int unsigned corner;

    function new(int unsigned src = SrcZero, int unsigned rate = 1, int unsigned half_w = 0,
                 int unsigned half_h = 0, int unsigned corner = 0, int off_x = 0, int off_y = 0,
                 bit last = 0);
      this.src = src;
      this.rate = rate;
      this.half_w = half_w;
      this.half_h = half_h;
      this.corner = corner;
      this.off_x = off_x;
      this.off_y = off_y;
      this.last = last;
    endfunction

    function logic [31:0] low_word();
      return {8'h00, 8'(off_y), 8'(off_x), 2'b00, 2'(rate), last, 3'(src)};
    endfunction

    function logic [31:0] high_word();
      return {8'h00, 8'(corner), 8'(half_h), 8'(half_w)};
    endfunction
  endclass

  typedef tme_step tme_program[$];

  function automatic tme_step step(int unsigned src, int unsigned rate, int unsigned half_w,
                                   int unsigned half_h, int unsigned corner = 0, int off_x = 0,
                                   int off_y = 0, bit last = 0);
    tme_step s = new(src, rate, half_w, half_h, corner, off_x, off_y, last);
    return s;
  endfunction

  // Signed Exp-Golomb length of one MVD component
  function automatic int unsigned eg_length(int v);
    longint unsigned u = (v > 0) ? 2 * longint'(v) : 1 - 2 * longint'(v);
    int unsigned msb = 0;
    for (int i = 0; i < 40; i++) begin
      if (u[i]) msb = i;
    end
    return 2 * msb + 1;
  endfunction

  function automatic int sext(logic [31:0] value, int unsigned bits);
    logic [31:0] shifted = value << (32 - bits);
    return $signed(shifted) >>> (32 - bits);
  endfunction

  // Record decoding
  typedef struct {
    int unsigned cx;
    int unsigned cy;
    int unsigned tag;
    int unsigned qp;
    int unsigned lambda;
    bit marked;
    bit last_col;
    bit last_pic;
    bit src_err;
    bit strip_err;
    bit field_err;
    bit refine;
    bit temporal;
    bit [1:0] budget_stop;
    int unsigned num_refs;
    bit metric_sad;
    bit bi;
    int unsigned cycles[2];
    int unsigned raster;
  } header_t;

  typedef struct {
    int mv_x;
    int mv_y;
    int unsigned sad;
    int unsigned satd;
    int unsigned cost;
    bit valid;
    bit in_picture;
    bit refined;
    bit satd_valid;
    int unsigned pu_index;
    int unsigned reserved;
  } entry_fields_t;

  function automatic header_t decode_header(logic [127:0] beat);
    header_t h;
    h.cx = beat[7:0];
    h.cy = beat[15:8];
    h.tag = beat[31:16];
    h.qp = beat[37:32];
    h.lambda = beat[55:40];
    h.marked = beat[56];
    h.last_col = beat[57];
    h.last_pic = beat[58];
    h.src_err = beat[59];
    h.strip_err = beat[60];
    h.field_err = beat[61];
    h.refine = beat[62];
    h.temporal = beat[63];
    h.budget_stop = beat[65:64];
    h.num_refs = beat[67:66];
    h.metric_sad = beat[68];
    h.bi = beat[69];
    h.cycles[0] = beat[91:72];
    h.cycles[1] = beat[111:92];
    h.raster = beat[127:112];
    return h;
  endfunction

  function automatic entry_fields_t decode_entry(logic [127:0] beat);
    entry_fields_t e;
    e.mv_x = sext(32'(beat[15:0]), 16);
    e.mv_y = sext(32'(beat[31:16]), 16);
    e.sad = beat[55:32];
    e.satd = beat[79:56];
    e.cost = beat[107:80];
    e.valid = beat[108];
    e.in_picture = beat[109];
    e.refined = beat[110];
    e.satd_valid = beat[111];
    e.pu_index = beat[120:112];
    e.reserved = beat[127:121];
    return e;
  endfunction

  typedef struct {
    int mv_x[2];
    int mv_y[2];
    int unsigned sad;
    int unsigned satd;
    int unsigned cost;
    bit valid;
    bit in_picture;
    bit refined;
    bit satd_valid;
    int unsigned pu_index;
  } bi_fields_t;

  function automatic bi_fields_t decode_bi_entry(logic [127:0] beat);
    bi_fields_t e;
    e.mv_x[0] = sext(32'(beat[11:0]), 12);
    e.mv_y[0] = sext(32'(beat[23:12]), 12);
    e.mv_x[1] = sext(32'(beat[35:24]), 12);
    e.mv_y[1] = sext(32'(beat[47:36]), 12);
    e.sad = beat[67:48];
    e.satd = beat[91:68];
    e.cost = beat[114:92];
    e.valid = beat[115];
    e.in_picture = beat[116];
    e.refined = beat[117];
    e.satd_valid = beat[118];
    e.pu_index = beat[127:119];
    return e;
  endfunction

  // Lane PU index of bi-prediction entry k: D's 2Nx2N, then per quarter its 32x32, its four
  // 16x16 and its sixteen 8x8 CUs
  function automatic int unsigned bi_pu_index(int unsigned k);
    int unsigned quarter = (k - 1) / 21;
    int unsigned place = (k - 1) % 21;
    int unsigned shapes = TbCfg.Amp ? 13 : 5;
    int unsigned pos;
    if (k == 0) return 0;
    if (place == 0) pos = 0;
    else if (place <= 4) pos = shapes * place;
    else pos = 5 * shapes + place - 5;
    return TbCfg.PusPerD + quarter * TbCfg.PusPerQuarter + pos;
  endfunction

  function automatic void decode_mvp(logic [127:0] beat, int unsigned unit, output int x,
                                     output int y);
    x = sext(32'(beat[24*unit+:12]), 12);
    y = sext(32'(beat[24*unit+12+:12]), 12);
  endfunction

  // One received record
  class tme_record;
    logic [127:0] beats[$];
    longint first_cycle;
    longint last_cycle;
    header_t header;
    int unsigned job_index;
  endclass

  // Errors found by the testbench classes; past the limit only counted
  int unsigned tb_errors;
  int unsigned tb_error_limit = 100;

  function automatic void tb_fail(string message);
    if (tb_errors < tb_error_limit) $error("%s", message);
    else if (tb_errors == tb_error_limit) $error("further errors are counted only");
    tb_errors++;
  endfunction

  // Job registers and the geometry derived from them
  class tme_job;
    int unsigned width;
    int unsigned height;
    bit bit10;
    int unsigned num_refs = 1;
    bit temporal;
    bit refine;
    bit amp;
    bit bi;
    // JOB_FME fields; -1 keeps what the staging register holds
    int metric = -1;
    int clip = -1;
    int unsigned program_index;
    int unsigned range_x;
    int unsigned range_y;
    int unsigned budget;
    int unsigned src_base;
    int unsigned src_stride;
    int unsigned ref_base[2];
    int unsigned ref_stride[2];
    int unsigned qp_base;
    int unsigned qp_stride;
    int unsigned fin_base;
    int unsigned fin_stride;
    int unsigned fout_base;
    int unsigned fout_stride;
    int tscale[2];
    int unsigned tag;
    // JOB_TILE fields; a count of 0 runs to the picture's last CTU column
    int unsigned tile_first;
    int unsigned tile_cols;
    // Field out shared with the jobs of other tiles: only the tile's blocks are filled before
    // the push, and the rest must keep what the other jobs wrote
    bit field_shared;

    // Set by the environment
    longint push_cycle;
    int model_records;
    bit expect_reject;
    int unsigned expect_reason;
    bit aborted;
    int unsigned index;
    tme_record records[$];
    longint end_cycle;
    bit checked;
    byte unsigned field_before[];
    // Record spacings where the drain bound applies
    longint first_spacing = -1;
    longint worst_spacing = -1;
    int unsigned spacings;

    function int unsigned bps();
      return bit10 ? 2 : 1;
    endfunction

    function int unsigned ctu_cols();
      return (width + 63) / 64;
    endfunction

    function int unsigned ctu_rows();
      return (height + 63) / 64;
    endfunction

    // CTU columns of the tile, and the CTUs of the job, which are those of its tile
    function int unsigned tile_count();
      return tile_cols != 0 ? tile_cols : ctu_cols() - tile_first;
    endfunction

    function int unsigned tile_last();
      return tile_first + tile_count() - 1;
    endfunction

    function int unsigned ctus();
      return tile_count() * ctu_rows();
    endfunction

    function int unsigned block_cols();
      return (width + 15) / 16;
    endfunction

    function int unsigned block_rows();
      return (height + 15) / 16;
    endfunction

    function logic [31:0] size_word();
      return {3'b000, 13'(height), 2'b00, 14'(width)};
    endfunction

    function logic [31:0] tile_word();
      return {8'h00, 8'(tile_cols), 9'h000, 7'(tile_first)};
    endfunction

    function logic [31:0] ctrl_word();
      return {
        16'(tag), 4'h0, 4'(program_index), 1'b0, bi, amp, refine, temporal, 2'(num_refs), bit10
      };
    endfunction

    function logic [31:0] fme_word();
      return {16'h0, 8'(clip), 6'h0, 2'(metric)};
    endfunction

    function logic [31:0] range_word();
      return {8'h00, 8'(range_y), 8'h00, 8'(range_x)};
    endfunction

    function void note_spacing(longint spacing, bit first);
      spacings++;
      if (first) first_spacing = spacing;
      else if (spacing > worst_spacing) worst_spacing = spacing;
    endfunction

    // Worst spacing and its excess over the budget (twice the budget for the first record)
    function string spacing_report();
      string later = worst_spacing < 0 ? "none" : $sformatf(
          "at most %0d apart (budget + %0d)", worst_spacing, worst_spacing - longint'(budget));
      return $sformatf(
          "drain: job %0d budget %0d, %0d records checked, first %0d (2 x budget + %0d), later %s",
          tag, budget, spacings, first_spacing, first_spacing - 2 * longint'(budget), later);
    endfunction

    function string describe();
      return $sformatf(
          "tag %0d %0dx%0d%s%s refs %0d range %0dx%0d budget %0d program %0d%s%s%s%s",
          tag,
          width,
          height,
          tile_first != 0 || tile_cols != 0 ? $sformatf(
              " tile %0d+%0d", tile_first, tile_count()
          ) : "",
          bit10 ? " 10-bit" : "",
          num_refs,
          range_x,
          range_y,
          budget,
          program_index,
          refine ? " refine" : "",
          amp ? " AMP" : "",
          bi ? " bi" : "",
          metric > 0 || clip > 0 ? $sformatf(
              " metric %0d clip %0d", metric, clip
          ) : ""
      );
    endfunction
  endclass

  // PU table of one lane, in record order
  typedef struct {
    int unsigned unit;
    int unsigned x;
    int unsigned y;
    int unsigned w;
    int unsigned h;
    int unsigned cu_x;
    int unsigned cu_y;
    int unsigned cu_size;
    int unsigned shape;
  } pu_geom_t;

  function automatic void add_cu(ref pu_geom_t pus[$], input int unsigned unit,
                                 input int unsigned cu_x, input int unsigned cu_y,
                                 input int unsigned n, input int unsigned shapes);
    int unsigned rect[13][4];
    rect[0]  = '{0, 0, n, n};
    rect[1]  = '{0, 0, n, n / 2};
    rect[2]  = '{0, n / 2, n, n / 2};
    rect[3]  = '{0, 0, n / 2, n};
    rect[4]  = '{n / 2, 0, n / 2, n};
    rect[5]  = '{0, 0, n, n / 4};
    rect[6]  = '{0, n / 4, n, 3 * n / 4};
    rect[7]  = '{0, 0, n, 3 * n / 4};
    rect[8]  = '{0, 3 * n / 4, n, n / 4};
    rect[9]  = '{0, 0, n / 4, n};
    rect[10] = '{n / 4, 0, 3 * n / 4, n};
    rect[11] = '{0, 0, 3 * n / 4, n};
    rect[12] = '{3 * n / 4, 0, n / 4, n};
    for (int unsigned s = 0; s < shapes; s++) begin
      pu_geom_t pu;
      pu.unit = unit;
      pu.x = cu_x + rect[s][0];
      pu.y = cu_y + rect[s][1];
      pu.w = rect[s][2];
      pu.h = rect[s][3];
      pu.cu_x = cu_x;
      pu.cu_y = cu_y;
      pu.cu_size = n;
      pu.shape = s;
      pus.push_back(pu);
    end
  endfunction

  function automatic void build_pu_table(ref pu_geom_t pus[$]);
    int unsigned shapes = TbCfg.Amp ? 13 : 5;
    pus.delete();
    add_cu(pus, 0, 0, 0, 64, shapes);
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned ox = 32 * (k % 2);
      int unsigned oy = 32 * (k / 2);
      add_cu(pus, k + 1, ox, oy, 32, shapes);
      for (int unsigned c = 0; c < 4; c++) begin
        add_cu(pus, k + 1, ox + 16 * (c % 2), oy + 16 * (c / 2), 16, shapes);
      end
      for (int unsigned c = 0; c < 16; c++) begin
        add_cu(pus, k + 1, ox + 8 * (c[0] + 2 * c[2]), oy + 8 * (c[1] + 2 * c[3]), 8, 1);
      end
    end
  endfunction

  // Lane PU index of the 16x16 2Nx2N PU over block (bx, by) of a CTU
  function automatic int unsigned pu16_index(int unsigned bx, int unsigned by);
    int unsigned k = (by / 2) * 2 + bx / 2;
    int unsigned c = (by % 2) * 2 + bx % 2;
    int unsigned shapes = TbCfg.Amp ? 13 : 5;
    return TbCfg.PusPerD + k * TbCfg.PusPerQuarter + shapes + c * shapes;
  endfunction

  // A buffer with guard bytes on both sides
  class tme_region;
    string name;
    int unsigned base;
    int unsigned bytes;
    int unsigned guard;
    bit writable;
  endclass

  // Memory layout of a test, with guard and access checks
  class tme_layout;
    tme_region regions[$];
    int unsigned next_free;
    int unsigned limit;
    int unsigned guard_bytes = 256;

    function new(int unsigned start, int unsigned limit);
      next_free  = start;
      this.limit = limit;
    endfunction

    static function logic [7:0] guard_value(int unsigned addr);
      return 8'hA5 ^ addr[7:0] ^ addr[15:8];
    endfunction

    // Place a buffer at the next address that is offset bytes above a multiple of align
    function int unsigned alloc(string name, int unsigned bytes, bit writable = 0,
                                int unsigned align = 64, int unsigned offset = 0);
      tme_region   r = new();
      int unsigned base = next_free + guard_bytes;
      base = ((base + align - 1 - offset) / align) * align + offset;
      if (base < next_free + guard_bytes) base += align;
      r.name = name;
      r.base = base;
      r.bytes = bytes;
      r.guard = guard_bytes;
      r.writable = writable;
      next_free = base + bytes + guard_bytes;
      if (next_free > limit) $fatal(1, "memory layout: %s does not fit below 0x%0h", name, limit);
      for (int unsigned a = base - guard_bytes; a < base; a++) tb_mem_write8(a, guard_value(a));
      for (int unsigned a = base + bytes; a < base + bytes + guard_bytes; a++) begin
        tb_mem_write8(a, guard_value(a));
      end
      regions.push_back(r);
      return base;
    endfunction

    function int check_guards();
      int errors = 0;
      foreach (regions[i]) begin
        tme_region r = regions[i];
        for (int unsigned a = r.base - r.guard; a < r.base + r.bytes + r.guard; a++) begin
          if (a == r.base) a = r.base + r.bytes;
          if (tb_mem_read8(a) != guard_value(a)) begin
            if (errors < 8) begin
              tb_fail($sformatf(
                      "guard byte at 0x%08h %s %s changed: expected 0x%02h seen 0x%02h",
                      a,
                      (a < r.base) ? "before" : "after",
                      (a < r.base) ? r.name : {"the end of ", r.name},
                      guard_value(
                          a
                      ),
                      tb_mem_read8(
                          a
                      )
                      ));
            end
            errors++;
          end
        end
      end
      return errors;
    endfunction

    function bit inside_region(int unsigned addr, int unsigned bytes, bit write);
      foreach (regions[i]) begin
        if (addr >= regions[i].base && addr + bytes <= regions[i].base + regions[i].bytes &&
            (!write || regions[i].writable)) begin
          return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // Sample access at either depth
  function automatic void put_sample(int unsigned base, int unsigned stride, int unsigned bps,
                                     int unsigned x, int unsigned y, int unsigned value);
    int unsigned addr = base + y * stride + x * bps;
    tb_mem_write8(addr, value & 8'hFF);
    if (bps == 2) tb_mem_write8(addr + 1, (value >> 8) & 8'h03);
  endfunction

  function automatic int unsigned get_sample(int unsigned base, int unsigned stride,
                                             int unsigned bps, int unsigned x, int unsigned y);
    int unsigned addr = base + y * stride + x * bps;
    if (bps == 2) return tb_mem_read8(addr) | ((tb_mem_read8(addr + 1) & 3) << 8);
    return tb_mem_read8(addr);
  endfunction

  function automatic int clamp(int v, int lo, int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  // Picture content
  class tme_content;
    tme_rng rng;

    function new(int unsigned seed);
      rng = new(seed);
    endfunction

    function void fill_flat(int unsigned base, int unsigned stride, int unsigned bps,
                            int unsigned w, int unsigned h, int unsigned value);
      for (int unsigned y = 0; y < h; y++) begin
        for (int unsigned x = 0; x < w; x++) put_sample(base, stride, bps, x, y, value);
      end
    endfunction

    function void fill_noise(int unsigned base, int unsigned stride, int unsigned bps,
                             int unsigned w, int unsigned h, int unsigned lo, int unsigned hi);
      for (int unsigned y = 0; y < h; y++) begin
        for (int unsigned x = 0; x < w; x++) begin
          put_sample(base, stride, bps, x, y, lo + rng.below(hi - lo + 1));
        end
      end
    endfunction

    // Smooth texture: a random grid of the given spacing, bilinear in between
    function void fill_texture(int unsigned base, int unsigned stride, int unsigned bps,
                               int unsigned w, int unsigned h, int unsigned spacing = 8);
      int unsigned grid_w = w / spacing + 2;
      int unsigned grid_h = h / spacing + 2;
      int unsigned grid[];
      int unsigned top = bps == 2 ? 1023 : 255;
      grid = new[grid_w * grid_h];
      foreach (grid[i]) grid[i] = rng.below(top + 1);
      for (int unsigned y = 0; y < h; y++) begin
        for (int unsigned x = 0; x < w; x++) begin
          int unsigned gx = x / spacing;
          int unsigned gy = y / spacing;
          int unsigned fx = x % spacing;
          int unsigned fy = y % spacing;
          int unsigned a = grid[gy*grid_w+gx];
          int unsigned b = grid[gy*grid_w+gx+1];
          int unsigned c = grid[(gy+1)*grid_w+gx];
          int unsigned d = grid[(gy+1)*grid_w+gx+1];
          int unsigned top_row = a * (spacing - fx) + b * fx;
          int unsigned bottom_row = c * (spacing - fx) + d * fx;
          int unsigned value = (top_row * (spacing - fy) + bottom_row * fy) / (spacing * spacing);
          put_sample(base, stride, bps, x, y, value);
        end
      end
    endfunction

    // Source from a reference: per 16x16 block motion (dx, dy) plus noise, edges replicated
    function void fill_moved(int unsigned dst, int unsigned dst_stride, int unsigned src,
                             int unsigned src_stride, int unsigned bps, int unsigned w,
                             int unsigned h, int dx[], int dy[], int unsigned noise);
      int unsigned top = bps == 2 ? 1023 : 255;
      int unsigned block_cols = (w + 15) / 16;
      for (int unsigned y = 0; y < h; y++) begin
        for (int unsigned x = 0; x < w; x++) begin
          int unsigned b = (y / 16) * block_cols + x / 16;
          int rx = clamp(int'(x) + dx[b], 0, int'(w) - 1);
          int ry = clamp(int'(y) + dy[b], 0, int'(h) - 1);
          int value = int'(get_sample(src, src_stride, bps, rx, ry));
          if (noise > 0) value += int'(rng.below(2 * noise + 1)) - int'(noise);
          put_sample(dst, dst_stride, bps, x, y, clamp(value, 0, top));
        end
      end
    endfunction

    function void fill_qp(int unsigned base, int unsigned stride, int unsigned cols,
                          int unsigned rows, int unsigned lo, int unsigned hi);
      for (int unsigned y = 0; y < rows; y++) begin
        for (int unsigned x = 0; x < cols; x++)
        tb_mem_write8(base + y * stride + x, lo + rng.below(hi - lo + 1));
      end
    endfunction

    // Luma plane of one frame of a raw file, 8 bits or 16-bit little-endian words; the
    // plane starts each frame of frame_bytes bytes (w * h * bps * 3 / 2 for 4:2:0)
    function bit load_raw(string path, int unsigned frame, int unsigned frame_bytes,
                          int unsigned base, int unsigned stride, int unsigned bps, int unsigned w,
                          int unsigned h);
      int fd;
      byte unsigned row[2 * MaxWidth];
      fd = $fopen(path, "rb");
      if (fd == 0) begin
        $error("cannot open %s", path);
        return 0;
      end
      if ($fseek(fd, frame * frame_bytes, 0) != 0) begin
        $error("%s has no frame %0d", path, frame);
        $fclose(fd);
        return 0;
      end
      for (int unsigned y = 0; y < h; y++) begin
        if ($fread(row, fd, 0, w * bps) != int'(w * bps)) begin
          $error("%s ends in frame %0d row %0d", path, frame, y);
          $fclose(fd);
          return 0;
        end
        for (int unsigned i = 0; i < w * bps; i++) tb_mem_write8(base + y * stride + i, row[i]);
      end
      $fclose(fd);
      return 1;
    endfunction
  endclass

  // Memory model settings, injected errors and statistics
  typedef struct {
    int unsigned lo;
    int unsigned hi;
    logic [1:0]  resp;
  } error_range_t;

  // The count-th burst of an ID issued after arming fails, extra_latency cycles late
  typedef struct {
    int unsigned id;
    int unsigned count;
    logic [1:0]  resp;
    int unsigned extra_latency;
    int unsigned lo;
    int unsigned hi;
  } timed_error_t;

  typedef struct {
    longint cycle;
    int unsigned id;
    int unsigned addr;
    int unsigned bytes;
  } ar_log_t;

  // An error response as the master took it: an R beat or a B response, with the start address
  // of its burst and the read bursts outstanding when it was taken
  typedef struct {
    longint cycle;
    bit write;
    int unsigned id;
    int unsigned addr;
    logic [1:0] resp;
    int unsigned outstanding;
  } error_log_t;

  class tme_dram_state;
    int unsigned latency_min = 8;
    int unsigned latency_max = 8;
    int unsigned ar_ready_pct = 100;
    int unsigned aw_ready_pct = 100;
    int unsigned w_ready_pct = 100;
    int unsigned b_latency = 4;
    bit interleave;
    bit check_access = 1;
    tme_layout layout;
    error_range_t error_ranges[$];
    error_range_t write_error_ranges[$];
    timed_error_t timed_armed[$];
    timed_error_t timed_fired[$];
    longint unsigned read_bytes[1<<AxiIdBits];
    longint unsigned read_bursts[1<<AxiIdBits];
    ar_log_t ar_log[$];
    bit log_reads;
    error_log_t error_log[$];
    int unsigned outstanding;
    int unsigned outstanding_peak;
    // Bursts whose address handshake filled the last free slot, and cycles spent full
    int unsigned limit_refills;
    longint unsigned limit_cycles;
    // A failing read burst answers with its error on the last beat only, and with the data on
    // the beats before it
    bit error_last_beat;
    int unsigned protocol_errors;
    // Edge of every B handshake, and a B response held back: the one numbered b_hold_index in
    // that log (-1 is off) is offered for the edge b_release_cycle, or never while that is 0.
    // b_held_cycle is the edge on which it was first ready but held.
    longint b_cycles[$];
    int b_hold_index = -1;
    longint b_release_cycle;
    longint b_held_cycle;

    function void arm_timed_error(int unsigned id, int unsigned count, logic [1:0] resp,
                                  int unsigned extra_latency);
      timed_error_t t;
      t.id = id;
      t.count = count;
      t.resp = resp;
      t.extra_latency = extra_latency;
      timed_armed.push_back(t);
    endfunction

    function void clear_statistics();
      foreach (read_bytes[i]) begin
        read_bytes[i]  = 0;
        read_bursts[i] = 0;
      end
      ar_log.delete();
      outstanding_peak = 0;
      limit_refills = 0;
      limit_cycles = 0;
    endfunction
  endclass

  // Stream sink settings and the records it collects
  class tme_sink_state;
    int unsigned ready_pct = 100;
    // After this percentage of accepted beats, the sink stalls for 1 to stall_max cycles
    int unsigned stall_max;
    int unsigned stall_pct;
    // From this beat of each record on, ready_pct gives way to slow_ready_pct (0 is off)
    int unsigned slow_from_beat;
    int unsigned slow_ready_pct;
    // TREADY stays low ahead of beat hold_beat of every record (-1 is off) until it rises for
    // the edge release_cycle, or for good while that is 0. held_cycle is the edge on which the
    // held beat was first seen offered, and held_tlast its TLAST.
    int hold_beat = -1;
    longint release_cycle;
    longint held_cycle;
    bit held_tlast;
    mailbox #(tme_record) records = new();
    int unsigned beats_received;
    int unsigned records_received;
    int unsigned protocol_errors;
  endclass

  class tme_apb_request;
    bit write;
    int unsigned addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit slverr;
    // Edge on which the access phase completed
    longint cycle;
    bit done;
  endclass

  // Port values just before a rising edge, taken by the testbench top for the tests' monitors.
  // Only the control fields and the addresses are kept.
  typedef struct {
    logic rst_n;
    logic irq;
    logic psel;
    logic penable;
    logic pwrite;
    logic pready;
    logic pslverr;
    logic [31:0] paddr;
    logic [31:0] pwdata;
    logic [31:0] prdata;
    logic ar_valid;
    logic ar_ready;
    logic [31:0] ar_addr;
    logic r_valid;
    logic r_ready;
    logic r_last;
    logic aw_valid;
    logic aw_ready;
    logic [31:0] aw_addr;
    logic [7:0] aw_len;
    logic w_valid;
    logic w_ready;
    logic b_valid;
    logic b_ready;
    logic [1:0] b_resp;
    logic t_valid;
    logic t_ready;
    logic t_last;
    logic [15:0] t_tag;
  } tme_port_sample_t;

  // What the bus models and the tests share. The testbench top updates cycle, irq and ports on
  // every rising clock edge, applies rst_n there and then triggers tick.
  class tme_bench;
    event tick;
    longint cycle;
    bit irq;
    tme_port_sample_t ports;
    bit rst_n;
    bit block_rst_n = 1'b1;
    mailbox #(tme_apb_request) apb = new();
    tme_dram_state dram = new();
    tme_sink_state sink = new();
  endclass

  tme_bench bench = new();

  // A lambda table close to the usual sqrt(0.57 * 2^((QP-12)/3)) in SAD units, 4 fraction bits
  function automatic int unsigned default_lambda(int unsigned qp);
    real lambda = $sqrt(0.57 * (2.0 ** ((real'(qp) - 12.0) / 3.0)));
    return int'(lambda * 16.0 + 0.5);
  endfunction

endpackage
