// Record and motion-field checks: against the reference model and from the record alone
package tme_tb_check_pkg;
  import tme_pkg::*;
  import tme_tb_pkg::*;

  typedef struct {
    string name;
    int unsigned lsb;
    int unsigned width;
    bit signed_value;
  } field_t;

  class tme_checker;
    pu_geom_t pu_table[$];
    int unsigned lambda_table[NumQp];
    int unsigned mismatch_limit = 20;
    int unsigned mismatches;
    field_t header_fields[$];
    field_t mvp_fields[$];
    field_t entry_fields[$];
    field_t bi_fields[$];

    // Invariant statistics
    int unsigned records_checked;
    int unsigned entries_checked;
    int unsigned marked_records;
    int unsigned budget_stops;

    function new();
      build_pu_table(pu_table);
      header_fields = '{
          '{"cx", 0, 8, 0},
          '{"cy", 8, 8, 0},
          '{"tag", 16, 16, 0},
          '{"qp", 32, 6, 0},
          '{"reserved", 38, 2, 0},
          '{"lambda", 40, 16, 0},
          '{"marked", 56, 1, 0},
          '{"last_col", 57, 1, 0},
          '{"last_pic", 58, 1, 0},
          '{"src_err", 59, 1, 0},
          '{"strip_err", 60, 1, 0},
          '{"field_err", 61, 1, 0},
          '{"refine", 62, 1, 0},
          '{"temporal", 63, 1, 0},
          '{"budget_stop_l0", 64, 1, 0},
          '{"budget_stop_l1", 65, 1, 0},
          '{"num_refs", 66, 2, 0},
          '{"metric_sad", 68, 1, 0},
          '{"bi", 69, 1, 0},
          '{"reserved", 70, 2, 0},
          '{"cycles_l0", 72, 20, 0},
          '{"cycles_l1", 92, 20, 0},
          '{"raster", 112, 16, 0}
      };
      for (int unsigned u = 0; u < NumUnits; u++) begin
        mvp_fields.push_back('{$sformatf("mvp_x[%0d]", u), 24 * u, 12, 1});
        mvp_fields.push_back('{$sformatf("mvp_y[%0d]", u), 24 * u + 12, 12, 1});
      end
      mvp_fields.push_back('{"reserved", 120, 8, 0});
      entry_fields = '{
          '{"mv_x", 0, 16, 1},
          '{"mv_y", 16, 16, 1},
          '{"sad", 32, 24, 0},
          '{"satd", 56, 24, 0},
          '{"cost", 80, 28, 0},
          '{"valid", 108, 1, 0},
          '{"inside", 109, 1, 0},
          '{"refined", 110, 1, 0},
          '{"satd_valid", 111, 1, 0},
          '{"pu_index", 112, 9, 0},
          '{"reserved", 121, 7, 0}
      };
      bi_fields = '{
          '{"l0_mv_x", 0, 12, 1},
          '{"l0_mv_y", 12, 12, 1},
          '{"l1_mv_x", 24, 12, 1},
          '{"l1_mv_y", 36, 12, 1},
          '{"sad", 48, 20, 0},
          '{"satd", 68, 24, 0},
          '{"cost", 92, 23, 0},
          '{"valid", 115, 1, 0},
          '{"inside", 116, 1, 0},
          '{"refined", 117, 1, 0},
          '{"satd_valid", 118, 1, 0},
          '{"pu_index", 119, 9, 0}
      };
      foreach (lambda_table[q]) lambda_table[q] = 0;
    endfunction

    function int field_value(logic [127:0] beat, field_t f);
      logic [31:0] raw = 32'(beat >> f.lsb) & ((32'd1 << f.width) - 1);
      return f.signed_value ? sext(raw, f.width) : int'(raw);
    endfunction

    function string beat_name(int unsigned beat);
      int unsigned lane_entries = TbCfg.Lanes * TbCfg.PusPerLane;
      if (beat == 0) return "header";
      if (beat < 3) return $sformatf("MVP lane %0d", beat - 1);
      if (beat - 3 < lane_entries) begin
        return $sformatf("lane %0d PU %0d", (beat - 3) / TbCfg.PusPerLane,
                         (beat - 3) % TbCfg.PusPerLane);
      end
      return $sformatf("bi entry %0d", beat - 3 - lane_entries);
    endfunction

    // Name every differing field of one beat
    function void report_beat(string where, int unsigned beat, logic [127:0] expected,
                              logic [127:0] seen);
      field_t fields[$];
      if (beat == 0) fields = header_fields;
      else if (beat < 3) fields = mvp_fields;
      else if (beat < 3 + TbCfg.Lanes * TbCfg.PusPerLane) fields = entry_fields;
      else fields = bi_fields;
      foreach (fields[i]) begin
        int e = field_value(expected, fields[i]);
        int s = field_value(seen, fields[i]);
        if (e != s) begin
          tb_fail(
              $sformatf(
              "%s %s field %s: expected %0d seen %0d", where, beat_name(beat), fields[i].name, e, s
              ));
        end
      end
    endfunction

    // Received records against the model's, field by field
    function int compare_records(tme_job job);
      int errors = 0;
      int count = job.records.size();
      int beats = tme_model_record_beats();
      if (beats != int'(TbCfg.RecordBeats)) begin
        tb_fail($sformatf(
                "model record length %0d, build record length %0d", beats, TbCfg.RecordBeats));
        return 1;
      end
      if (!job.aborted && count != job.model_records) begin
        tb_fail($sformatf(
                "job %0d: %0d records expected, %0d seen", job.tag, job.model_records, count));
        errors++;
      end
      if (job.aborted && count > job.model_records) begin
        tb_fail(
            $sformatf(
            "aborted job %0d: %0d records seen, the job has %0d", job.tag, count, job.model_records
            ));
        errors++;
      end
      // The model's own records must satisfy the invariants too
      for (int r = 0; r < job.model_records; r++) begin
        tme_record record = new();
        for (int b = 0; b < beats; b++) begin
          bit [127:0] beat;
          tme_model_beat(r, b, beat);
          record.beats.push_back(beat);
        end
        record.header = decode_header(record.beats[0]);
        check_record(job, record, r, "model ");
      end

      for (int r = 0; r < count && r < job.model_records; r++) begin
        tme_record record = job.records[r];
        for (int b = 0; b < beats; b++) begin
          bit [127:0] expected;
          tme_model_beat(r, b, expected);
          if (expected !== record.beats[b]) begin
            errors++;
            if (mismatches < mismatch_limit) begin
              string where = $sformatf(
                  "job %0d record %0d (CTU %0d,%0d)", job.tag, r, record.header.cx, record.header.cy
              );
              report_beat(where, b, expected, record.beats[b]);
            end else begin
              tb_errors++;
            end
            mismatches++;
          end
        end
      end
      return errors;
    endfunction

    // Written motion field against the model, byte by byte; bytes the job does not write keep
    // their value from the push, and an aborted job may leave any entry unwritten
    function int compare_field(tme_job job);
      int errors = 0;
      for (int unsigned by = 0; by < job.block_rows(); by++) begin
        for (int unsigned i = 0; i < job.fout_stride; i++) begin
          int unsigned addr = job.fout_base + by * job.fout_stride + i;
          int expected = tme_model_field_byte(addr);
          int unsigned seen = tb_mem_read8(addr);
          int unsigned untouched = job.field_before[by*job.fout_stride+i];
          bit ok;
          if (expected < 0) ok = seen == untouched;
          else if (job.aborted) ok = seen == expected || seen == untouched;
          else ok = seen == expected;
          if (!ok) begin
            if (errors < 16) begin
              tb_fail($sformatf(
                      "job %0d field block (%0d,%0d) byte %0d at 0x%08h: expected %s seen 0x%02h",
                      job.tag,
                      i / 16,
                      by,
                      i % 16,
                      addr,
                      expected < 0 ? $sformatf(
                          "unwritten 0x%02h", untouched
                      ) : $sformatf(
                          "0x%02h", expected
                      ),
                      seen
                      ));
            end else begin
              tb_errors++;
            end
            errors++;
          end
        end
      end
      return errors;
    endfunction

    function bit lane_enabled(tme_job job, int unsigned lane);
      return lane < TbCfg.Lanes && lane < job.num_refs;
    endfunction

    function int unsigned qp_of(tme_job job, int unsigned cx, int unsigned cy);
      int unsigned qp = tb_mem_read8(job.qp_base + cy * job.qp_stride + cx);
      return qp > MaxQp ? MaxQp : qp;
    endfunction

    function void check(bit condition, string where, string message);
      if (!condition) tb_fail({where, ": ", message});
    endfunction

    // Everything a record must satisfy by itself
    function void check_record(tme_job job, tme_record record, int unsigned expected_raster,
                               string source = "");
      header_t h = record.header;
      string where = $sformatf(
          "%sjob %0d record %0d (CTU %0d,%0d)", source, job.tag, expected_raster, h.cx, h.cy
      );
      int unsigned cols = job.tile_count();
      int unsigned total = job.ctus();
      int unsigned cx = job.tile_first + expected_raster % cols;
      int unsigned cy = expected_raster / cols;
      int mvp_x[2][NumUnits];
      int mvp_y[2][NumUnits];
      logic [127:0] beat0 = record.beats[0];
      records_checked++;

      // Position and order, in the tile scan with picture positions
      check(h.raster == cy * job.ctu_cols() + cx, where, $sformatf(
            "raster index %0d, expected %0d", h.raster, cy * job.ctu_cols() + cx));
      check(h.cx == cx && h.cy == cy, where, $sformatf(
            "position (%0d,%0d) is not record %0d of the tile", h.cx, h.cy, expected_raster));
      check(h.tag == job.tag, where, $sformatf("tag %0d", h.tag));
      check(h.last_col == (h.cx == job.tile_last()), where, $sformatf(
            "last-of-row flag %0b", h.last_col));
      check(h.last_pic == (expected_raster == total - 1), where, $sformatf(
            "last-of-picture flag %0b", h.last_pic));
      check(h.num_refs == job.num_refs, where, $sformatf("number of references %0d", h.num_refs));
      check(h.temporal == job.temporal, where, $sformatf("temporal flag %0b", h.temporal));
      check(h.marked == (h.src_err | h.strip_err | h.field_err), where, $sformatf(
            "marked %0b with error flags %0b%0b%0b", h.marked, h.src_err, h.strip_err, h.field_err
            ));
      check(h.metric_sad == (job.metric == MetricSad), where, $sformatf(
            "metric flag %0b, the job's metric is %0d", h.metric_sad, job.metric));
      check(h.bi == job.bi, where, $sformatf("bi-prediction flag %0b", h.bi));
      check(beat0[39:38] == 0 && beat0[71:70] == 0, where, "reserved header bits set");

      // Marked CTUs carry no result
      if (h.marked) begin
        marked_records++;
        check(
            h.qp == 0 && h.lambda == 0 && h.budget_stop == 0 && h.cycles[0] == 0 &&
              h.cycles[1] == 0,
            where, "marked CTU with QP, lambda or search fields set");
        check(record.beats[1] == 0 && record.beats[2] == 0, where, "marked CTU with MVPs");
        for (int b = 3; b < record.beats.size(); b++) begin
          logic [127:0] kept = record.beats[b] & {7'h0, 9'h1FF, 2'b00, 1'b1, 109'h0};
          if (b >= 3 + TbCfg.Lanes * TbCfg.PusPerLane) begin
            kept = record.beats[b] & {9'h1FF, 2'b00, 1'b1, 116'h0};
          end
          check(record.beats[b] == kept, where, $sformatf(
                "marked CTU, %s carries a result", beat_name(b)));
        end
        return;
      end

      // Header fields from the job and the tables
      check(h.qp == qp_of(job, h.cx, h.cy), where, $sformatf(
            "QP %0d, map gives %0d", h.qp, qp_of(job, h.cx, h.cy)));
      check(h.lambda == lambda_table[h.qp], where, $sformatf(
            "lambda %0d, table gives %0d for QP %0d", h.lambda, lambda_table[h.qp], h.qp));
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (lane_enabled(job, lane)) begin
          check(h.cycles[lane] <= job.budget, where, $sformatf(
                "lane %0d search cycles %0d above the budget %0d", lane, h.cycles[lane], job.budget
                ));
          if (h.budget_stop[lane]) budget_stops++;
        end else begin
          check(h.cycles[lane] == 0 && !h.budget_stop[lane], where, $sformatf(
                "disabled lane %0d has search fields", lane));
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        for (int unsigned u = 0; u < NumUnits; u++) begin
          decode_mvp(record.beats[1+lane], u, mvp_x[lane][u], mvp_y[lane][u]);
        end
        check(record.beats[1+lane][127:120] == 0, where, "reserved MVP bits set");
        if (!lane_enabled(job, lane)) begin
          check(record.beats[1+lane] == 0, where, $sformatf("disabled lane %0d has MVPs", lane));
        end
      end

      // Entries: flags, ranges and the cost from the header's MVPs
      for (int unsigned lane = 0; lane < TbCfg.Lanes; lane++) begin
        for (int unsigned p = 0; p < TbCfg.PusPerLane; p++) begin
          logic [127:0] raw = record.beats[3+lane*TbCfg.PusPerLane+p];
          entry_fields_t e = decode_entry(raw);
          pu_geom_t pu = pu_table[p];
          bit in_picture = 64 * h.cx + pu.cu_x + pu.cu_size <= job.width &&
              64 * h.cy + pu.cu_y + pu.cu_size <= job.height;
          string at = $sformatf("%s lane %0d PU %0d", where, lane, p);
          entries_checked++;
          check(e.pu_index == p, at, $sformatf("PU index %0d", e.pu_index));
          check(e.in_picture == in_picture, at, $sformatf("inside flag %0b", e.in_picture));
          check(e.reserved == 0, at, "reserved bits set");
          if (!lane_enabled(job, lane) || (pu.shape >= 5 && !job.amp)) begin
            check(
                e.mv_x == 0 && e.mv_y == 0 && e.sad == 0 && e.satd == 0 && e.cost == 0 &&
                  !e.valid && !e.refined && !e.satd_valid,
                at, "entry of a disabled lane or feature carries a result");
            continue;
          end
          check(e.valid, at, "valid flag clear");
          if (e.refined) begin
            check(
                e.mv_x >= -4 * int'(job.range_x) && e.mv_x <= 4 * int'(job.range_x) - 4 &&
                  e.mv_y >= -4 * int'(job.range_y) && e.mv_y <= 4 * int'(job.range_y) - 4,
                at, $sformatf("refined MV (%0d,%0d) outside the range", e.mv_x, e.mv_y));
          end else begin
            check(e.mv_x % 4 == 0 && e.mv_y % 4 == 0, at, $sformatf(
                  "unrefined MV (%0d,%0d) is not integer", e.mv_x, e.mv_y));
            check(
                e.mv_x / 4 >= -int'(job.range_x) && e.mv_x / 4 < int'(job.range_x) &&
                  e.mv_y / 4 >= -int'(job.range_y) && e.mv_y / 4 < int'(job.range_y),
                at, $sformatf("MV (%0d,%0d) outside the range", e.mv_x, e.mv_y));
            check(e.sad % (pu.unit == 0 ? 32 : 8) == 0, at, $sformatf(
                  "IME SAD %0d is not a multiple of the unit's scale", e.sad));
            check(!e.satd_valid && e.satd == 0, at, "SATD on an unrefined entry");
          end
          begin
            int unsigned bits = eg_length(
                e.mv_x - mvp_x[lane][pu.unit]
            ) + eg_length(
                e.mv_y - mvp_y[lane][pu.unit]
            );
            int unsigned distortion = e.refined && !h.metric_sad ? e.satd : e.sad;
            longint unsigned cost = distortion + ((longint'(h.lambda) * bits + 8) >> 4);
            check(e.cost == cost, at, $sformatf(
                  "cost %0d, distortion %0d + lambda %0d x %0d bits gives %0d",
                  e.cost,
                  distortion,
                  h.lambda,
                  bits,
                  cost
                  ));
          end
        end
      end
      if (TbCfg.Bi) check_bi_entries(job, record, where, mvp_x, mvp_y);
    endfunction

    // Bi-prediction entries: the lanes' final MVs, and the cost from both MVDs against the
    // header's MVPs with the metric the header names
    function void check_bi_entries(tme_job job, tme_record record, string where,
                                   int mvp_x[2][NumUnits], int mvp_y[2][NumUnits]);
      header_t h = record.header;
      for (int unsigned k = 0; k < BiEntries; k++) begin
        int unsigned beat = 3 + TbCfg.Lanes * TbCfg.PusPerLane + k;
        int unsigned p = bi_pu_index(k);
        pu_geom_t pu = pu_table[p];
        bi_fields_t e = decode_bi_entry(record.beats[beat]);
        bit in_picture = 64 * h.cx + pu.cu_x + pu.cu_size <= job.width &&
            64 * h.cy + pu.cu_y + pu.cu_size <= job.height;
        string at = $sformatf("%s bi entry %0d", where, k);
        entries_checked++;
        check(e.pu_index == p, at, $sformatf("PU index %0d, expected %0d", e.pu_index, p));
        check(e.in_picture == in_picture, at, $sformatf("inside flag %0b", e.in_picture));
        if (!job.bi) begin
          logic [127:0] kept = record.beats[beat] & {9'h1FF, 2'b00, 1'b1, 116'h0};
          check(record.beats[beat] == kept, at,
                "entry of a job without bi-prediction has a result");
          continue;
        end
        check(e.valid && e.satd_valid, at, "valid or SATD-valid flag clear");
        check(e.refined == h.refine, at, $sformatf(
              "refined flag %0b with the header's refinement flag %0b", e.refined, h.refine));
        begin
          int unsigned bits = 0;
          longint unsigned cost;
          for (int unsigned lane = 0; lane < 2; lane++) begin
            entry_fields_t l = decode_entry(record.beats[3+lane*TbCfg.PusPerLane+p]);
            check(e.mv_x[lane] == l.mv_x && e.mv_y[lane] == l.mv_y, at, $sformatf(
                  "L%0d MV (%0d,%0d), the lane entry has (%0d,%0d)",
                  lane,
                  e.mv_x[lane],
                  e.mv_y[lane],
                  l.mv_x,
                  l.mv_y
                  ));
            bits += eg_length(
                e.mv_x[lane] - mvp_x[lane][pu.unit]
            ) + eg_length(
                e.mv_y[lane] - mvp_y[lane][pu.unit]
            );
          end
          cost = (h.metric_sad ? e.sad : e.satd) + ((longint'(h.lambda) * bits + 8) >> 4);
          check(e.cost == cost, at, $sformatf(
                "cost %0d, %s %0d + lambda %0d x %0d bits gives %0d",
                e.cost,
                h.metric_sad ? "SAD" : "SATD",
                h.metric_sad ? e.sad : e.satd,
                h.lambda,
                bits,
                cost
                ));
        end
      end
    endfunction

    // MVPs of the header from the rule: the left CTU's integer result, the row above's final
    // 16x16 result, the scaled temporal entry, zero. Left results that were refined do not
    // show their integer MV, so such units are skipped.
    function void check_mvps(tme_job job);
      int unsigned cols = job.tile_count();
      int unsigned tile_end = job.tile_first + cols;
      int unsigned quarter_pu[NumUnits];
      int unsigned shapes = TbCfg.Amp ? 13 : 5;
      quarter_pu[0] = 0;
      quarter_pu[1] = TbCfg.PusPerD + TbCfg.PusPerQuarter;
      quarter_pu[2] = quarter_pu[1];
      quarter_pu[3] = TbCfg.PusPerD + 3 * TbCfg.PusPerQuarter;
      quarter_pu[4] = quarter_pu[3];
      foreach (job.records[r]) begin
        header_t h = job.records[r].header;
        if (h.marked) continue;
        for (int unsigned lane = 0; lane < TbCfg.Lanes; lane++) begin
          if (!lane_enabled(job, lane)) continue;
          for (int unsigned u = 0; u < NumUnits; u++) begin
            int seen_x;
            int seen_y;
            int expected_x = 0;
            int expected_y = 0;
            bit found = 0;
            bit skip = 0;
            int unsigned qx = (u - 1) % 2;
            int unsigned qy = (u - 1) / 2;
            decode_mvp(job.records[r].beats[1+lane], u, seen_x, seen_y);

            // Left, inside the tile
            if (h.cx > job.tile_first && r >= 1 && !job.records[r-1].header.marked) begin
              entry_fields_t e = decode_entry(
                  job.records[r-1].beats[3+lane*TbCfg.PusPerLane+quarter_pu[u]]
              );
              if (e.refined) skip = 1;
              expected_x = e.mv_x;
              expected_y = e.mv_y;
              found = 1;
            end

            // Above, from the bottom block row of the CTU row above, inside the tile
            if (!found && h.cy > 0) begin
              int unsigned column;
              int above_index;
              if (u == 0) column = (h.cx + 1 < tile_end) ? 4 * h.cx + 4 : 4 * h.cx + 3;
              else column = 4 * h.cx + 2 * qx + 1;
              above_index = int'((h.cy - 1) * cols + column / 4) - int'(job.tile_first);
              if (column < job.block_cols() && r >= cols && above_index >= 0 &&
                  above_index < job.records.size()) begin
                tme_record above = job.records[above_index];
                if (!above.header.marked) begin
                  entry_fields_t e = decode_entry(
                      above.beats[3+lane*TbCfg.PusPerLane+pu16_index(column%4, 3)]
                  );
                  expected_x = e.mv_x;
                  expected_y = e.mv_y;
                  found = 1;
                end
              end
            end

            // Temporal, scaled by the lane's factor
            if (!found && job.temporal) begin
              int unsigned bx = (u == 0) ? 4 * h.cx + 2 : 4 * h.cx + 2 * qx + 1;
              int unsigned by = (u == 0) ? 4 * h.cy + 2 : 4 * h.cy + 2 * qy + 1;
              if (bx < job.block_cols() && by < job.block_rows()) begin
                int unsigned addr = job.fin_base + by * job.fin_stride + 16 * bx;
                if (tb_mem_read8(addr + 8) >> lane & 1) begin
                  int vx = sext(
                      tb_mem_read8(addr + 4 * lane) | (tb_mem_read8(addr + 4 * lane + 1) << 8), 16
                  );
                  int vy = sext(
                      tb_mem_read8(
                          addr + 4 * lane + 2
                      ) | (tb_mem_read8(
                          addr + 4 * lane + 3
                      ) << 8),
                      16
                  );
                  expected_x = clamp((vx * job.tscale[lane] + 128) >>> 8, -2048, 2047);
                  expected_y = clamp((vy * job.tscale[lane] + 128) >>> 8, -2048, 2047);
                  found = 1;
                end
              end
            end
            if (skip) continue;
            check(seen_x == expected_x && seen_y == expected_y, $sformatf(
                  "job %0d CTU (%0d,%0d) lane %0d unit %0d", job.tag, h.cx, h.cy, lane, u),
                  $sformatf(
                  "MVP (%0d,%0d), the predictor rule gives (%0d,%0d)",
                  seen_x,
                  seen_y,
                  expected_x,
                  expected_y
                  ));
          end
        end
      end
    endfunction

    // The written field against the records of the same job
    function void check_field_against_records(tme_job job);
      foreach (job.records[r]) begin
        header_t h = job.records[r].header;
        for (int unsigned by = 0; by < 4; by++) begin
          for (int unsigned bx = 0; bx < 4; bx++) begin
            int unsigned gx = 4 * h.cx + bx;
            int unsigned gy = 4 * h.cy + by;
            int unsigned addr = job.fout_base + gy * job.fout_stride + 16 * gx;
            string at = $sformatf("job %0d field block (%0d,%0d)", job.tag, gx, gy);
            if (gx >= job.block_cols() || gy >= job.block_rows()) continue;
            for (int unsigned lane = 0; lane < 2; lane++) begin
              int expected_x = 0;
              int expected_y = 0;
              bit expected_valid = !h.marked && lane_enabled(job, lane);
              int seen_x = sext(
                  tb_mem_read8(addr + 4 * lane) | (tb_mem_read8(addr + 4 * lane + 1) << 8), 16
              );
              int seen_y = sext(
                  tb_mem_read8(addr + 4 * lane + 2) | (tb_mem_read8(addr + 4 * lane + 3) << 8), 16
              );
              bit seen_valid = tb_mem_read8(addr + 8) >> lane;
              if (expected_valid) begin
                entry_fields_t e = decode_entry(
                    job.records[r].beats[3+lane*TbCfg.PusPerLane+pu16_index(bx, by)]
                );
                expected_x = e.mv_x;
                expected_y = e.mv_y;
              end
              check(seen_x == expected_x && seen_y == expected_y && seen_valid == expected_valid,
                    at, $sformatf(
                    "lane %0d entry (%0d,%0d) valid %0b, the record gives (%0d,%0d) valid %0b",
                    lane,
                    seen_x,
                    seen_y,
                    seen_valid,
                    expected_x,
                    expected_y,
                    expected_valid
                    ));
            end
            check((tb_mem_read8(addr + 8) & 8'hFC) == 0, at, "flag byte has reserved bits set");
            for (int unsigned i = 9; i < 16; i++) begin
              check(tb_mem_read8(addr + i) == 0, at, $sformatf("byte %0d is not zero", i));
            end
          end
        end
      end
    endfunction
  endclass

endpackage
