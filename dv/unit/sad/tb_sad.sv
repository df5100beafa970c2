// Unit testbench of tme_sad against a rectangle-sum model of every PU
module tb_sad #(
    parameter bit Large = 1'b0
);
  import tme_pkg::*;

  localparam tme_cfg_t Cfg = Large ? TmeCfgLarge : TmeCfgSmall;
  localparam int unsigned Side = QuarterSize;
  localparam int unsigned NumPus = Cfg.PusPerQuarter;
  localparam int unsigned Dim = Cfg.SadDim;
  localparam int unsigned Passes = Cfg.SadPasses;
  localparam int unsigned MaxSample = 2 ** TruncBits - 1;
  localparam int unsigned TagBits = $bits(cand_tag_t);
  localparam int unsigned HalfPeriod = 5;
  localparam longint unsigned MaxCycles = 200_000;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned FlatPairs = 4;
  localparam int unsigned CheckerSides = 5;
  localparam int unsigned NumPatterns = FlatPairs + 3 * CheckerSides + 1 + 64;
  localparam int unsigned RandomResets = 3;

  typedef logic [TruncBits-1:0] sample_t;
  typedef sample_t block_t[Side][Side];

  typedef struct {
    int unsigned x;
    int unsigned y;
    int unsigned w;
    int unsigned h;
  } rect_t;

  typedef struct {
    cand_tag_t       tag;
    longint unsigned cycle;
    int unsigned     sad[NumPus];
  } expect_t;

  typedef enum int unsigned {
    KindDirected,
    KindUniform,
    KindExtreme,
    KindNear,
    KindOneHot,
    KindFlat
  } kind_e;

  // One candidate of a plan, and what follows it
  typedef struct {
    kind_e       kind;
    int unsigned pattern;
    int unsigned gap;
    bit          reset;
    int unsigned partial_passes;
  } step_t;

  // DUT ports
  logic                                                        clk = 1'b0;
  logic                                                        rst_n = 1'b0;
  logic                                                        sad_valid;
  logic            [       1:0]                                sad_pass;
  cand_tag_t                                                   sad_tag;
  logic            [   Dim-1:0][       Dim-1:0][TruncBits-1:0] sad_ref;
  logic            [   Dim-1:0][       Dim-1:0][TruncBits-1:0] sad_src;
  logic                                                        pu_valid;
  cand_tag_t                                                   pu_tag;
  logic            [NumPus-1:0][RawSadBits-1:0]                pu_sad;

  // Scoreboard
  rect_t                                                       pu_rect       [NumPus];
  expect_t                                                     expected      [     $];
  longint unsigned                                             cycle = 0;
  int unsigned                                                 errors = 0;
  int unsigned                                                 sent = 0;
  int unsigned                                                 checked = 0;
  int unsigned                                                 dropped = 0;
  int unsigned                                                 resets = 0;
  int unsigned                                                 abandoned = 0;
  int unsigned                                                 max_sad = 0;

  tme_sad #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sad_valid_i(sad_valid),
      .sad_pass_i (sad_pass),
      .sad_tag_i  (sad_tag),
      .sad_ref_i  (sad_ref),
      .sad_src_i  (sad_src),
      .pu_valid_o (pu_valid),
      .pu_tag_o   (pu_tag),
      .pu_sad_o   (pu_sad)
  );

  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // PU list of a quarter, built from the PU order tables
  function automatic rect_t cu_pu(int unsigned x0, int unsigned y0, int unsigned n,
                                  int unsigned position);
    case (position)
      0: return '{x0, y0, n, n};
      1: return '{x0, y0, n, n / 2};
      2: return '{x0, y0 + n / 2, n, n / 2};
      3: return '{x0, y0, n / 2, n};
      4: return '{x0 + n / 2, y0, n / 2, n};
      5: return '{x0, y0, n, n / 4};
      6: return '{x0, y0 + n / 4, n, 3 * n / 4};
      7: return '{x0, y0, n, 3 * n / 4};
      8: return '{x0, y0 + 3 * n / 4, n, n / 4};
      9: return '{x0, y0, n / 4, n};
      10: return '{x0 + n / 4, y0, 3 * n / 4, n};
      11: return '{x0, y0, 3 * n / 4, n};
      default: return '{x0 + 3 * n / 4, y0, n / 4, n};
    endcase
  endfunction

  function automatic int unsigned z_x(int unsigned k, int unsigned m);
    return m * (k[0] + 2 * k[2]);
  endfunction

  function automatic int unsigned z_y(int unsigned k, int unsigned m);
    return m * (k[1] + 2 * k[3]);
  endfunction

  function automatic void build_pu_list();
    int unsigned positions = Cfg.Amp ? 13 : 5;
    int unsigned index = 0;
    for (int unsigned position = 0; position < positions; position++) begin
      pu_rect[index++] = cu_pu(0, 0, 32, position);
    end
    for (int unsigned k = 0; k < 4; k++) begin
      for (int unsigned position = 0; position < positions; position++) begin
        pu_rect[index++] = cu_pu(z_x(k, 16), z_y(k, 16), 16, position);
      end
    end
    for (int unsigned k = 0; k < 16; k++) begin
      pu_rect[index++] = cu_pu(z_x(k, 8), z_y(k, 8), 8, 0);
    end
    if (index != NumPus) $fatal(1, "PU list has %0d entries, expected %0d", index, NumPus);
  endfunction

  // Reference model
  function automatic void model(input block_t source, input block_t reference,
                                output int unsigned sad[NumPus]);
    int unsigned diff[Side][Side];
    for (int y = 0; y < Side; y++) begin
      for (int x = 0; x < Side; x++) begin
        diff[y][x] = source[y][x] > reference[y][x] ? source[y][x] - reference[y][x] :
            reference[y][x] - source[y][x];
      end
    end
    for (int p = 0; p < NumPus; p++) begin
      sad[p] = 0;
      for (int y = pu_rect[p].y; y < pu_rect[p].y + pu_rect[p].h; y++) begin
        for (int x = pu_rect[p].x; x < pu_rect[p].x + pu_rect[p].w; x++) begin
          sad[p] += diff[y][x];
        end
      end
    end
  endfunction

  // Stimulus patterns
  function automatic void fill(output block_t block, input int unsigned value);
    foreach (block[y, x]) block[y][x] = sample_t'(value);
  endfunction

  // Squares of the given side alternate between 0 and the largest sample
  function automatic void fill_checker(output block_t block, input int unsigned side,
                                       input bit phase);
    foreach (block[y, x]) begin
      block[y][x] = ((x / side + y / side + phase) % 2) != 0 ? sample_t'(MaxSample) : '0;
    end
  endfunction

  // Flat pairs, checkerboards against their inverse, themselves and zero, rows against
  // columns, and one hot sample in each 4x4 block
  function automatic void directed_pattern(input int unsigned index, output block_t source,
                                           output block_t reference);
    int unsigned checker_end = FlatPairs + 3 * CheckerSides;
    if (index < FlatPairs) begin
      fill(source, index[0] ? MaxSample : 0);
      fill(reference, index[1] ? MaxSample : 0);
    end else if (index < checker_end) begin
      int unsigned side = 1 << ((index - FlatPairs) / 3);
      int unsigned variant = (index - FlatPairs) % 3;
      fill_checker(source, side, 1'b0);
      if (variant == 2) fill(reference, 0);
      else fill_checker(reference, side, variant == 0);
    end else if (index == checker_end) begin
      foreach (source[y, x]) begin
        source[y][x] = sample_t'(y);
        reference[y][x] = sample_t'(x);
      end
    end else begin
      int unsigned block = index - checker_end - 1;
      fill(source, 0);
      fill(reference, 0);
      reference[4*(block/8)+$urandom_range(3)][4*(block%8)+$urandom_range(3)] =
          sample_t'(MaxSample);
    end
  endfunction

  function automatic void make_candidate(input step_t step, output block_t source,
                                         output block_t reference);
    case (step.kind)
      KindDirected: directed_pattern(step.pattern, source, reference);
      KindUniform, KindNear: begin
        foreach (source[y, x]) source[y][x] = sample_t'($urandom);
        if (step.kind == KindNear) begin
          foreach (reference[y, x]) begin
            int value = int'(source[y][x]) + int'($urandom_range(6)) - 3;
            reference[y][x] = sample_t'(value < 0 ? 0 : value > MaxSample ? MaxSample : value);
          end
        end else begin
          foreach (reference[y, x]) reference[y][x] = sample_t'($urandom);
        end
      end
      KindExtreme: begin
        foreach (source[y, x]) source[y][x] = $urandom_range(1) ? sample_t'(MaxSample) : '0;
        foreach (reference[y, x]) reference[y][x] = $urandom_range(1) ? sample_t'(MaxSample) : '0;
      end
      KindOneHot: begin
        fill(source, 0);
        fill(reference, 0);
        reference[$urandom_range(Side-1)][$urandom_range(Side-1)] = sample_t'(MaxSample);
      end
      default: begin
        fill(source, $urandom_range(MaxSample));
        fill(reference, $urandom_range(MaxSample));
      end
    endcase
  endfunction

  // Plans
  function automatic step_t random_step(input kind_e kind, input int unsigned gap);
    return '{kind: kind, pattern: 0, gap: gap, reset: 1'b0, partial_passes: 0};
  endfunction

  function automatic void plan_directed(ref step_t plan[$]);
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned index = 0; index < NumPatterns; index++) begin
        plan.push_back('{kind: KindDirected, pattern: index,
                       gap: round == 0 ? 0 : $urandom_range(3), reset: 1'b0, partial_passes: 0});
      end
    end

    // Reset with results in flight, then a candidate in the first cycle after it
    plan.push_back(random_step(KindUniform, 0));
    plan.push_back(random_step(KindUniform, 0));
    plan[$].reset = 1'b1;
    plan.push_back(random_step(KindExtreme, 0));
    plan.push_back(random_step(KindUniform, 0));

    // Candidates dropped after each number of passes, followed at once by complete ones,
    // and one dropped by a reset
    for (int unsigned passes = 1; passes < Passes; passes++) begin
      plan[$].partial_passes = passes;
      plan.push_back(random_step(KindUniform, 0));
    end
    if (Passes > 1) begin
      plan[$].partial_passes = 2;
      plan[$].reset = 1'b1;
      plan.push_back(random_step(KindUniform, 0));
    end
  endfunction

  function automatic void plan_random(ref step_t plan[$], input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned draw = $urandom_range(99);
      kind_e kind = draw < 55 ? KindUniform : draw < 75 ? KindExtreme : draw < 88 ? KindNear :
          draw < 96 ? KindOneHot : KindFlat;
      plan.push_back(random_step(kind, $urandom_range(1) ? $urandom_range(4, 1) : 0));
    end
    repeat (RandomResets) plan[$urandom_range(count-1)].reset = 1'b1;
    if (Passes > 1) begin
      repeat (count / 32) begin
        plan[$urandom_range(count-1)].partial_passes = $urandom_range(Passes - 1, 1);
      end
    end
  endfunction

  // Driver
  task automatic drive_pass(input block_t source, input block_t reference, input cand_tag_t tag,
                            input int unsigned pass);
    int unsigned y0 = Dim * (pass / 2);
    int unsigned x0 = Dim * (pass % 2);
    @(negedge clk);
    sad_valid = 1'b1;
    sad_pass  = 2'(pass);
    sad_tag   = tag;
    for (int y = 0; y < Dim; y++) begin
      for (int x = 0; x < Dim; x++) begin
        sad_src[y][x] = source[y0+y][x0+x];
        sad_ref[y][x] = reference[y0+y][x0+x];
      end
    end
  endtask

  // Idle cycles carry noise that must be ignored
  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      sad_valid = 1'b0;
      sad_pass  = 2'($urandom);
      sad_tag   = cand_tag_t'(TagBits'($urandom));
      for (int y = 0; y < Dim; y++) begin
        for (int x = 0; x < Dim; x++) begin
          sad_src[y][x] = sample_t'($urandom);
          sad_ref[y][x] = sample_t'($urandom);
        end
      end
    end
  endtask

  // A candidate dropped after some of its passes, which must give no result
  task automatic abandon(input block_t source, input block_t reference, input int unsigned passes);
    cand_tag_t tag = cand_tag_t'(TagBits'($urandom));
    for (int unsigned pass = 0; pass < passes; pass++) begin
      drive_pass(source, reference, tag, pass);
    end
    abandoned++;
  endtask

  task automatic reset_in_traffic();
    @(negedge clk);
    sad_valid = 1'b0;
    #1 rst_n = 1'b0;
    dropped += expected.size();
    expected.delete();
    resets++;
    repeat (2) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic run(input step_t plan[$]);
    block_t  source;
    block_t  reference;
    expect_t entry;
    foreach (plan[i]) begin
      make_candidate(plan[i], source, reference);
      entry.tag = cand_tag_t'(TagBits'($urandom));
      model(source, reference, entry.sad);
      foreach (entry.sad[p]) max_sad = entry.sad[p] > max_sad ? entry.sad[p] : max_sad;
      for (int unsigned pass = 0; pass < Passes; pass++) begin
        drive_pass(source, reference, entry.tag, pass);
      end
      entry.cycle = cycle;
      expected.push_back(entry);
      sent++;
      if (plan[i].partial_passes != 0) abandon(reference, source, plan[i].partial_passes);
      if (plan[i].reset) reset_in_traffic();
      idle(plan[i].gap);
    end
  endtask

  // Monitor
  always @(negedge clk) begin
    if (!rst_n) begin
      if (pu_valid !== 1'b0) begin
        errors++;
        $error("pu_valid_o is %b in reset", pu_valid);
      end
    end else if (pu_valid === 1'b1) begin
      if (expected.size() == 0) begin
        errors++;
        $error("cycle %0d: result without a candidate", cycle);
      end else begin
        expect_t entry;
        entry = expected.pop_front();
        checked++;
        if (cycle - entry.cycle != u_dut.Latency) begin
          errors++;
          $error("cycle %0d: result %0d cycles after the last pass, expected %0d", cycle,
                 cycle - entry.cycle, u_dut.Latency);
        end
        if (pu_tag !== entry.tag) begin
          errors++;
          $error("cycle %0d: tag %h, expected %h", cycle, pu_tag, entry.tag);
        end
        for (int p = 0; p < NumPus; p++) begin
          if (pu_sad[p] !== RawSadBits'(entry.sad[p])) begin
            errors++;
            if (errors <= MaxReports) begin
              $error("cycle %0d: PU %0d (%0d,%0d %0dx%0d) SAD %0d, expected %0d", cycle, p,
                     pu_rect[p].x, pu_rect[p].y, pu_rect[p].w, pu_rect[p].h, pu_sad[p],
                     entry.sad[p]);
            end
          end
        end
      end
    end else if (pu_valid !== 1'b0) begin
      errors++;
      $error("cycle %0d: pu_valid_o is %b", cycle, pu_valid);
    end
    if (rst_n && expected.size() != 0 && cycle > expected[0].cycle + u_dut.Latency) begin
      errors++;
      $error("cycle %0d: no result for the candidate of cycle %0d", cycle, expected[0].cycle);
      void'(expected.pop_front());
    end
  end

  // Watchdog
  initial begin
    wait (cycle >= MaxCycles);
    $fatal(1, "watchdog: still running after %0d cycles", MaxCycles);
  end

  initial begin
    string test;
    int unsigned count;
    step_t plan[$];
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("count=%d", count)) count = 1000;
    build_pu_list();

    sad_valid = 1'b0;
    sad_pass  = '0;
    sad_tag   = '0;
    sad_src   = '0;
    sad_ref   = '0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;

    case (test)
      "directed": plan_directed(plan);
      "random": plan_random(plan, count);
      default: $fatal(1, "unknown test %s", test);
    endcase
    run(plan);
    idle(u_dut.Latency + 2);

    if (expected.size() != 0 || checked + dropped != sent) begin
      errors++;
      $error("%0d candidates sent, %0d checked, %0d dropped by reset, %0d outstanding", sent,
             checked, dropped, expected.size());
    end
    if (sent == 0) begin
      errors++;
      $error("no candidate was sent");
    end
    $display("tb_sad %s %s: %0d candidates, %0d checked, %0d dropped by %0d resets,",
             Large ? "large" : "small", test, sent, checked, dropped, resets,
             " %0d abandoned, largest SAD %0d, %0d errors", abandoned, max_sad, errors);
    if (errors != 0) $fatal(1, "tb_sad failed");
    $finish;
  end

endmodule
