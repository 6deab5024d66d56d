// =============================================================================
// brg_tb_walk_tests.svh : time-walk correction tests at the top level
// =============================================================================

    // ---- time-walk correction --------------------------------------------------
    task walk_tests(string name, output bit known);
      known = 1;
      case (name)
        "walk_corners":       test_walk_corners();
        "walk_registers":     test_walk_registers();
        "walk_back_to_back":  test_walk_back_to_back();
        "walk_reset":         test_walk_reset();
        "walk_random_state":  test_walk_random_state();
        "walk_off_random_state": test_walk_off_random_state();
        "walk_rated_load":    test_walk_rated(200);
        "walk_ics_edges":     test_walk_ics_edges();
        default: known = 0;
      endcase
      if (known) $display("%s: ended at clock %0d", name, vif.cycle);
    endtask

    // =========================================================================
    // Table mirror and reference
    // =========================================================================
    localparam int     WALK_ENTRY_MAX = (1 << (WALK_VALUE_W - 1)) - 1;
    localparam int     WALK_ENTRY_MIN = -(1 << (WALK_VALUE_W - 1));
    localparam int     WALK_DESC_MASK = 32'h0F03_FFFF;
    localparam int     WALK_SHIFT_MAX = (1 << WALK_SHIFT_W) - 1;
    localparam longint WALK16_MAX     = (longint'(1) << (WALK16_W - 1)) - 1;
    localparam longint WALK16_MIN     = -(longint'(1) << (WALK16_W - 1));
    localparam int     WALK_SUM_ONE   = 1 << LANE_FRAC_W;

    // photon levels of the corner runs, keV
    localparam int  WALK_LEVELS         = 5;
    localparam int  WALK_CORNER_SPACING = 152;
    localparam int  WALK_CAL_REPEATS    = 2;
    localparam int  WALK_REPEATS        = 16;
    localparam int  WALK_SWEEP_PHOTONS  = 2400;
    localparam int  WALK_SWEEP_SPACING  = 96;
    localparam real WALK_SWEEP_REACH    = 0.002;

    typedef enum int {
      WALK_CASE_BELOW,
      WALK_CASE_PAST,
      WALK_CASE_SHIFT0,
      WALK_CASE_SHIFT15,
      WALK_CASE_F_ZERO,
      WALK_CASE_F_MAX,
      WALK_CASE_NEGATIVE_D,
      WALK_CASE_SATURATED,
      WALK_CASE_OFF,
      WALK_CASE_PARTIAL,
      WALK_CASE_SLOPE_TIE,
      WALK_CASE_TIME_TIE,
      WALK_CASE_CTRL_REFUSED,
      WALK_CASE_TABLE_REFUSED,
      WALK_CASE_CASES
    } walk_case_e;

    // one local single as the model's vector record gives it
    typedef struct {
      int trig_id;
      int block;
      int crystal;
      int sum;
      int energy;
      int skew;
      int walk_sum;
      int fine;
      int walk16;
    } walk_record_t;

    // where a walk sum falls on its block's curve, and WALK16 there
    typedef struct {
      int     k;
      longint f;
      bit     below;
      bit     past;
      bit     saturated;
      bit     tie;
      longint value;
    } walk_point_t;

    covergroup cg_walk_case with function sample(int kind);
      cp_case : coverpoint kind {
        bins below          = {WALK_CASE_BELOW};
        bins past           = {WALK_CASE_PAST};
        bins shift0         = {WALK_CASE_SHIFT0};
        bins shift15        = {WALK_CASE_SHIFT15};
        bins f_zero         = {WALK_CASE_F_ZERO};
        bins f_max          = {WALK_CASE_F_MAX};
        bins negative_d     = {WALK_CASE_NEGATIVE_D};
        bins saturated      = {WALK_CASE_SATURATED};
        bins off            = {WALK_CASE_OFF};
        bins partial        = {WALK_CASE_PARTIAL};
        bins slope_tie      = {WALK_CASE_SLOPE_TIE};
        bins time_tie       = {WALK_CASE_TIME_TIE};
        bins ctrl_refused   = {WALK_CASE_CTRL_REFUSED};
        bins table_refused  = {WALK_CASE_TABLE_REFUSED};
      }
    endgroup

    int walk_base[NUM_BLOCKS];
    int walk_shift[NUM_BLOCKS];
    int walk_w[NUM_BLOCKS][WALK_SEGS];
    int walk_d[NUM_BLOCKS][WALK_SEGS];
    int walk_hits[WALK_CASE_CASES];
    int walk_disagree;

    function bit [31:0] walk_segment_word(int w, int d);
      return {16'(d), 16'(w)};
    endfunction

    function bit [31:0] walk_descriptor(int base, int shift);
      return (32'(base) & ((32'(1) << WALK_BASE_W) - 1)) | (32'(shift) << WALK_SHIFT_LSB);
    endfunction

    // one block's descriptor and segments, through the window and into the mirror
    task walk_load_block(int block, int base, int shift, int w[WALK_SEGS], int d[WALK_SEGS]);
      for (int k = 0; k < WALK_SEGS; k++) begin
        env.write_walk_word(block * WALK_SEGS + k, walk_segment_word(w[k], d[k]));
        walk_w[block][k] = sext(w[k] & 16'hffff, 16);
        walk_d[block][k] = sext(d[k] & 16'hffff, 16);
      end
      env.write_walk_word(TBL_WALK_DESC_BASE + block, walk_descriptor(base, shift));
      walk_base[block]  = base & ((1 << WALK_BASE_W) - 1);
      walk_shift[block] = shift;
    endtask

    // the curves that the environment loaded, taken into the mirror
    function void walk_take_mirror();
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        walk_base[b]  = env.mcfg.walk_base(b);
        walk_shift[b] = env.mcfg.walk_shift(b);
        for (int k = 0; k < WALK_SEGS; k++) begin
          walk_w[b][k] = env.mcfg.walk_start(b, k);
          walk_d[b][k] = env.mcfg.walk_rise(b, k);
        end
      end
    endfunction

    // A continuous curve through start values, each rise reaching the next start. The
    // last rise continues the slope of the one before it.
    function void walk_continuous(int start[WALK_SEGS], output int w[WALK_SEGS],
                                  output int d[WALK_SEGS]);
      for (int k = 0; k < WALK_SEGS; k++) w[k] = start[k];
      for (int k = 0; k < WALK_SEGS - 1; k++) d[k] = start[k+1] - start[k];
      d[WALK_SEGS-1] = d[WALK_SEGS-2];
    endfunction

    // the rendered curve of a block sampled at the segment starts, in fraction units
    function void walk_rendered(int block, int base, int shift, output int w[WALK_SEGS],
                                output int d[WALK_SEGS]);
      int start[WALK_SEGS];
      int next;
      for (int k = 0; k < WALK_SEGS; k++) begin
        start[k] = int'($floor(env.scanner.walk_fraction(block, real'(base + (k << shift))) + 0.5));
      end
      walk_continuous(start, w, d);
      next = int'($floor(env.scanner.walk_fraction(block, real'(base + (WALK_SEGS << shift))) + 0.5));
      d[WALK_SEGS-1] = next - start[WALK_SEGS-1];
    endfunction

    // WALK16 of a walk sum S256 on the mirrored curve
    function walk_point_t walk_point(int block, int walk_sum);
      walk_point_t p;
      longint u;
      longint product;
      longint value;
      int s;
      int width;
      s     = walk_shift[block];
      width = s + LANE_FRAC_W;
      u     = longint'(walk_sum) - longint'(walk_base[block]) * WALK_SUM_ONE;
      p.below = 0;
      p.past  = 0;
      if (u < 0) begin
        p.k     = 0;
        p.f     = 0;
        p.below = 1;
      end else if ((u >>> width) > WALK_SEGS - 1) begin
        p.k    = WALK_SEGS - 1;
        p.f    = (longint'(1) << width) - 1;
        p.past = 1;
      end else begin
        p.k = int'(u >>> width);
        p.f = u & ((longint'(1) << width) - 1);
      end

      // rounded half up at sixteenths of an LSB, then limited to 20 bits
      product = longint'(walk_d[block][p.k]) * p.f;
      p.tie   = (product & ((longint'(1) << (s + 4)) - 1)) == (longint'(1) << (s + 3));
      value   = 16 * longint'(walk_w[block][p.k]) +
                ((product + (longint'(1) << (s + 3))) >>> (s + 4));
      p.saturated = value > WALK16_MAX || value < WALK16_MIN;
      if (value > WALK16_MAX) value = WALK16_MAX;
      if (value < WALK16_MIN) value = WALK16_MIN;
      p.value = value;
      return p;
    endfunction

    // fields of a vector record, split at spaces
    function void walk_fields(string line, output string fields[$]);
      int from;
      fields.delete();
      from = 0;
      for (int i = 0; i <= line.len(); i++) begin
        if (i < line.len() && line[i] != " ") continue;
        if (i > from) fields.push_back(line.substr(from, i - 1));
        from = i + 1;
      end
    endfunction

    // records of local singles from index first on, which carry the Anger sum
    // signed decimal field, which atoi() would take as 0 where a minus leads
    function int walk_number(string field);
      int value;
      if ($sscanf(field, "%d", value) != 1) value = 0;
      return value;
    endfunction

    // The walk sum, the hit's FINE entry and the model's WALK16 close the record.
    function void walk_records(int first, output walk_record_t rows[$]);
      walk_record_t r;
      string fields[$];
      int last;
      rows.delete();
      for (int i = first; i < env.model.records.size(); i++) begin
        walk_fields(env.model.records[i], fields);
        last = fields.size() - 1;
        if (last < 15 || fields[0] != "single") begin
          env.fail($sformatf("walk: model record %0d not parsed: %s", i,
                             env.model.records[i].substr(0, 40)));
          continue;
        end
        r.trig_id  = walk_number(fields[1]);
        r.block    = walk_number(fields[2]);
        r.crystal  = walk_number(fields[5]);
        r.sum      = walk_number(fields[6]);
        r.energy   = walk_number(fields[7]);
        r.skew     = walk_number(fields[12]);
        r.walk_sum = walk_number(fields[last-2]);
        r.fine     = walk_number(fields[last-1]);
        r.walk16   = walk_number(fields[last]);
        rows.push_back(r);
      end
    endfunction

    // The cases of the correction that these singles met, with WALK_EN as given. The
    // walk sum must be 256 S plus at most 4 x 255 plus 2, and WALK16 must agree here,
    // in the model's function and in the model's own record.
    function void walk_classify(walk_record_t rows[$], bit enabled);
      walk_point_t p;
      longint      modelled;
      longint      sixteenths;
      foreach (rows[i]) begin
        if (rows[i].walk_sum < rows[i].sum * WALK_SUM_ONE + 2 ||
            rows[i].walk_sum > rows[i].sum * WALK_SUM_ONE + 4 * (WALK_SUM_ONE - 1) + 2) begin
          walk_disagree++;
          if (walk_disagree <= 4) begin
            env.fail($sformatf("walk: block %0d S %0d with walk sum %0d in the model", rows[i].block,
                               rows[i].sum, rows[i].walk_sum));
          end
        end
        if (!enabled) begin
          walk_hits[WALK_CASE_OFF]++;
          if (rows[i].walk16 != 0) begin
            walk_disagree++;
            if (walk_disagree <= 4) begin
              env.fail($sformatf("walk: block %0d WALK16 %0d in the model with WALK_EN clear",
                                 rows[i].block, rows[i].walk16));
            end
          end
          continue;
        end
        p        = walk_point(rows[i].block, rows[i].walk_sum);
        modelled = longint'(env.mcfg.walk_value(rows[i].block, rows[i].walk_sum));
        if (p.value != modelled || p.value != longint'(rows[i].walk16)) begin
          walk_disagree++;
          if (walk_disagree <= 4) begin
            env.fail($sformatf("walk: trigger %0d of block %0d, S256 %0d gives WALK16 %0d here, %0d in the model and %0d in its record",
                               rows[i].trig_id, rows[i].block, rows[i].walk_sum, p.value, modelled,
                               rows[i].walk16));
          end
        end
        if (p.below) walk_hits[WALK_CASE_BELOW]++;
        if (p.past) walk_hits[WALK_CASE_PAST]++;
        if (!p.below && !p.past && walk_shift[rows[i].block] == 0) walk_hits[WALK_CASE_SHIFT0]++;
        if (!p.below && !p.past && walk_shift[rows[i].block] == WALK_SHIFT_MAX) begin
          walk_hits[WALK_CASE_SHIFT15]++;
        end
        if (!p.below && !p.past && p.f == 0) walk_hits[WALK_CASE_F_ZERO]++;
        if (!p.below && !p.past &&
            p.f == (longint'(1) << (walk_shift[rows[i].block] + LANE_FRAC_W)) - 1) begin
          walk_hits[WALK_CASE_F_MAX]++;
        end
        if (walk_d[rows[i].block][p.k] < 0 && p.f > 0) walk_hits[WALK_CASE_NEGATIVE_D]++;
        if (p.saturated) walk_hits[WALK_CASE_SATURATED]++;
        if (p.tie) walk_hits[WALK_CASE_SLOPE_TIE]++;
        sixteenths = longint'(rows[i].fine) - 16 * longint'(rows[i].skew) - p.value;
        if ((sixteenths & 15) == 8) walk_hits[WALK_CASE_TIME_TIE]++;
        if (rows[i].energy < env.mcfg.e_low) walk_hits[WALK_CASE_PARTIAL]++;
      end
    endfunction

    function void walk_cover_cases();
      for (int c = 0; c < WALK_CASE_CASES; c++) begin
        if (walk_hits[c] > 0) cg_walk_case.sample(c);
      end
    endfunction

    // the cases a test was written for, each met by at least one single or access
    function void walk_require(walk_case_e cases[$], string label);
      foreach (cases[i]) begin
        $display("%s: %s %0d", label, cases[i].name(), walk_hits[cases[i]]);
        if (walk_hits[cases[i]] == 0) env.fail($sformatf("%s: case %s not met", label, cases[i].name()));
      end
      walk_cover_cases();
    endfunction

    // WALK_EN in the format word of every RUN rise since the reset, in order
    function void walk_check_formats(bit expected[$], string label);
      int seen;
      bit [63:0] w;
      seen = 0;
      foreach (env.lm.words[i]) begin
        w = env.lm.words[i];
        if (w[63:62] != LM_TAG || w[61:58] != TAG_FORMAT) continue;
        if (seen < expected.size() && w[FMT_WALK_BIT] != expected[seen]) begin
          env.fail($sformatf("%s: format word %0d %016h carries walk %0b, WALK_EN was %0b", label,
                             seen, w, w[FMT_WALK_BIT], expected[seen]));
        end
        seen++;
      end
      $display("%s: %0d format words, %0d runs", label, seen, expected.size());
      if (seen != expected.size()) begin
        env.fail($sformatf("%s: %0d format words for %0d RUN rises", label, seen, expected.size()));
      end
    endfunction

    task walk_expect_ctrl(bit expected, string when);
      bit [31:0] value;
      env.apb.read(REG_WALK_CTRL, value);
      if (value != 32'(expected)) begin
        env.fail($sformatf("WALK_CTRL reads 0x%08h %s, expected %0d", value, when, expected));
      end
    endtask

    // the whole table through the window, auto-incrementing
    task walk_read_table(output int data[$]);
      env.apb.table_read(TBL_WALK, 0, TBL_WALK_SIZE, data);
    endtask

    // Read-back against the words written, the descriptors' unused bits as zero
    function void walk_compare_table(int seen[$], int written[$], string how);
      int expected;
      int wrong;
      wrong = 0;
      foreach (written[a]) begin
        expected = (a >= TBL_WALK_DESC_BASE) ? written[a] & WALK_DESC_MASK : written[a];
        if (a < seen.size() && seen[a] == expected) continue;
        if (wrong < 8) begin
          env.fail($sformatf("walk: table word %0d read %s is 0x%08h, written 0x%08h, expected 0x%08h",
                             a, how, (a < seen.size()) ? seen[a] : 0, written[a], expected));
        end
        wrong++;
      end
      if (wrong > 8) env.fail($sformatf("walk: %0d table words wrong read %s", wrong, how));
    endfunction

    // RUN cleared and the block drained to idle, with the last traffic well ahead
    task walk_stop();
      repeat (2000) @(posedge vif.clk);
      stop_and_settle();
    endtask

    // =========================================================================
    // Corners of the curve
    // =========================================================================
    // Photons of each level in every block, one block after the other, with a remote
    // partner for every fourth so that prompt words carry corrected TOFs as well.
    task walk_place_levels(int repeats, output longint unsigned last);
      longint unsigned t;
      int n;
      t = vif.now + 400;
      t = t - ((t - longint'(env.scanner.strobe_phase)) & 3);
      n = 0;
      for (int r = 0; r < repeats; r++) begin
        for (int level = 0; level < WALK_LEVELS; level++) begin
          for (int b = 0; b < NUM_BLOCKS; b++) begin
            photon(b, walk_crystal(b), walk_photon_kev(b, level), t, walk_phase(b, n));
            if (n % 4 == 0) remote(0, t + 1, 300, 511.0);
            t += WALK_CORNER_SPACING;
            n++;
          end
        end
      end
      last = t;
    endtask

    // Photons of blocks 1 and 3 within WALK_SWEEP_REACH of the level of their narrow
    // curves, each at a phase of its own. Without noise a photon gives the same walk sum
    // in every run, so the curves of the second run can be placed on sums that the first
    // run measured.
    real walk_sweep_kev[$];
    int  walk_sweep_phase[$];

    function void walk_plan_sweep();
      int block;
      walk_sweep_kev.delete();
      walk_sweep_phase.delete();
      for (int n = 0; n < WALK_SWEEP_PHOTONS; n++) begin
        block = walk_sweep_block(n);
        walk_sweep_kev.push_back(walk_level_kev(walk_sweep_level(block)) *
                                 (1.0 + WALK_SWEEP_REACH * (real'($urandom_range(0, 9999)) / 5000.0 - 1.0)));
        walk_sweep_phase.push_back($urandom_range(0, 4095));
      end
    endfunction

    function int walk_sweep_block(int n);
      return (n % 2 == 0) ? 1 : 3;
    endfunction

    function int walk_sweep_level(int block);
      return (block == 1) ? 4 : 3;
    endfunction

    task walk_place_sweep(longint unsigned from, output longint unsigned last);
      longint unsigned t;
      int block;
      t = from;
      foreach (walk_sweep_kev[n]) begin
        block = walk_sweep_block(n);
        photon(block, walk_crystal(block), walk_sweep_kev[n], t, walk_sweep_phase[n]);
        if (n % 4 == 0) remote(0, t + 1, 300, 511.0);
        t += WALK_SWEEP_SPACING;
      end
      last = t;
    endtask

    // Bases of blocks 1 and 3 that put one measured walk sum at f = 0 and another at
    // f = 2^(s+8) - 1, both inside the curve. With WALK_SHIFT 0, f is the sum's low byte
    // wherever the base lies. With WALK_SHIFT 1 the parity of the segment start decides
    // between 0 and 256 added to it.
    function bit walk_edge_bases(walk_record_t rows[$], output int base1, output int base3);
      int zero[NUM_BLOCKS];
      int full[NUM_BLOCKS];
      foreach (zero[b]) begin
        zero[b] = -1;
        full[b] = -1;
      end
      foreach (rows[i]) begin
        if (rows[i].walk_sum % WALK_SUM_ONE == 0) zero[rows[i].block] = rows[i].walk_sum;
        if (rows[i].walk_sum % WALK_SUM_ONE == WALK_SUM_ONE - 1) full[rows[i].block] = rows[i].walk_sum;
      end
      if (zero[1] >= 0 && full[3] >= 0) begin
        base1 = zero[1] / WALK_SUM_ONE - 7;
        base3 = full[3] / WALK_SUM_ONE - 15;
        return 1;
      end
      if (full[1] >= 0 && zero[3] >= 0) begin
        base1 = full[1] / WALK_SUM_ONE - 7;
        base3 = zero[3] / WALK_SUM_ONE - 14;
        return 1;
      end
      return 0;
    endfunction

    function real walk_level_kev(int level);
      case (level)
        0:       return 150.0;
        1:       return 250.0;
        2:       return 350.0;
        3:       return 450.0;
        default: return 511.0;
      endcase
    endfunction

    // Blocks 1 and 3 take every photon at the level of their narrow curves, because
    // the sums of one level spread over about 150 units.
    function real walk_photon_kev(int block, int level);
      case (block)
        1:       return walk_level_kev(4);
        3:       return walk_level_kev(3);
        default: return walk_level_kev(level);
      endcase
    endfunction

    // The sum depends on where the pulse falls between strobes, so blocks 1 and 3 keep
    // one phase. Photons start on a strobe and the spacing is a whole number of strobe
    // periods.
    function int walk_phase(int block, int n);
      if (block == 1 || block == 3) return 2048;
      return (n * 977) % 4096;
    endfunction

    function int walk_crystal(int block);
      return 16 * (5 + block % 6) + 4 + block;
    endfunction

    // the photon level of an energy, nearest on the table scale
    function int walk_level(int energy);
      int best;
      real gap;
      real distance;
      best = 0;
      gap  = 1.0e9;
      for (int level = 0; level < WALK_LEVELS; level++) begin
        distance = real'(energy) - walk_level_kev(level) * ENERGY_PER_KEV;
        if (distance < 0.0) distance = -distance;
        if (distance < gap) begin
          gap  = distance;
          best = level;
        end
      end
      return best;
    endfunction

    task walk_wait_until(longint unsigned coarse);
      while (coarse_diff(vif.now, coarse) < 0) @(posedge vif.clk);
    endtask

    // One curve per block, placed on the sums that the first run measured, so that the
    // levels meet every case of the correction:
    //   0  WALK_SHIFT 4, level 2 inside, lower levels below, higher ones past
    //   1  WALK_SHIFT 0 around level 4
    //   2  WALK_SHIFT 15 from 0, D at its most negative in segment 0
    //   3  WALK_SHIFT 1 around level 3, f at 0 and 1
    //   4  a step table that saturates high
    //   5  a step table that saturates low
    //   6  a falling curve with levels past its end
    //   7  the rendered curve of the block
    task walk_design(real sums[NUM_BLOCKS][WALK_LEVELS], int base1, int base3);
      int w[WALK_SEGS];
      int d[WALK_SEGS];
      int start[WALK_SEGS];
      int base;

      for (int k = 0; k < WALK_SEGS; k++) start[k] = 400 + 150 * k;
      walk_continuous(start, w, d);
      walk_load_block(0, int'(sums[0][2]) - 128, 4, w, d);

      for (int k = 0; k < WALK_SEGS; k++) start[k] = 2000 - 90 * k;
      walk_continuous(start, w, d);
      walk_load_block(1, base1, 0, w, d);

      for (int k = 0; k < WALK_SEGS; k++) start[k] = -32768 + 2000 * k;
      walk_continuous(start, w, d);
      w[0] = WALK_ENTRY_MAX;
      d[0] = WALK_ENTRY_MIN;
      walk_load_block(2, 0, WALK_SHIFT_MAX, w, d);

      for (int k = 0; k < WALK_SEGS; k++) start[k] = 1500 - 7 * k * k;
      walk_continuous(start, w, d);
      walk_load_block(3, base3, 1, w, d);

      foreach (w[k]) begin
        w[k] = 30000;
        d[k] = 30000;
      end
      walk_load_block(4, int'(sums[4][1]) - 2048, 8, w, d);
      foreach (w[k]) begin
        w[k] = -30000;
        d[k] = -30000;
      end
      walk_load_block(5, int'(sums[5][1]) - 2048, 8, w, d);

      for (int k = 0; k < WALK_SEGS; k++) start[k] = 3000 - 180 * k;
      walk_continuous(start, w, d);
      walk_load_block(6, int'(sums[6][2]) - 512, 6, w, d);

      base = int'(sums[7][0]) - 1024;
      if (base < 0) base = 0;
      walk_rendered(7, base, 10, w, d);
      walk_load_block(7, base, 10, w, d);
    endtask

    // A first run with WALK_EN clear measures each block's sums, the curves are then
    // written around them, and a second run with WALK_EN set meets every case. The
    // environment checks every single's timestamp and every prompt word of both runs.
    task test_walk_corners();
      walk_record_t rows[$];
      real sums[NUM_BLOCKS][WALK_LEVELS];
      int counts[NUM_BLOCKS][WALK_LEVELS];
      int low[NUM_BLOCKS][WALK_LEVELS];
      int high[NUM_BLOCKS][WALK_LEVELS];
      longint unsigned last;
      int first;
      int level;
      int base1;
      int base3;

      // Without noise the sweep's sums stay on the narrow curves.
      imports(1, 8'h01);
      knobs.pileup_percent = 0;
      knobs.walk_render    = 1;
      knobs.walk_en        = 0;
      knobs.noise_sigma    = 0.0;
      knobs.drift_codes    = 0.0;
      env.bring_up();
      env.set_walk(0);

      // sums measured with the correction off
      env.set_run(1);
      walk_place_levels(WALK_CAL_REPEATS, last);
      walk_plan_sweep();
      walk_place_sweep(last, last);
      walk_wait_until(last + 400);
      walk_stop();
      env.model.join_ready();
      walk_records(0, rows);
      foreach (sums[b, l]) begin
        sums[b][l]   = 0.0;
        counts[b][l] = 0;
        low[b][l]    = 1 << WALK_BASE_W;
        high[b][l]   = 0;
      end
      foreach (rows[i]) begin
        level = walk_level(rows[i].energy);
        sums[rows[i].block][level] += real'(rows[i].sum);
        counts[rows[i].block][level]++;
        if (rows[i].sum < low[rows[i].block][level]) low[rows[i].block][level] = rows[i].sum;
        if (rows[i].sum > high[rows[i].block][level]) high[rows[i].block][level] = rows[i].sum;
      end
      foreach (sums[b, l]) begin
        if (counts[b][l] == 0) begin
          sums[b][l] = walk_level_kev(l) * ENERGY_PER_KEV;
          continue;
        end
        sums[b][l] /= real'(counts[b][l]);
        $display("walk corners: block %0d at %3.0f keV, S %8.1f over %0d singles, %0d to %0d", b,
                 walk_level_kev(l), sums[b][l], counts[b][l], low[b][l], high[b][l]);
      end
      walk_classify(rows, 0);
      first = env.model.records.size();
      $display("walk corners: %0d singles with the correction off", first);
      if (!walk_edge_bases(rows, base1, base3)) begin
        env.fail("walk corners: no walk sums of blocks 1 and 3 to put at f = 0 and f = 2^(s+8) - 1");
        base1 = int'(sums[1][4]) - 8;
        base3 = int'(sums[3][3]) - 16;
      end
      $display("walk corners: WALK_BASE %0d in block 1 and %0d in block 3", base1, base3);

      // the curves, then the run with the correction on
      walk_design(sums, base1, base3);
      env.set_walk(1);
      walk_expect_ctrl(1, "after the write at idle");
      env.set_run(1);
      walk_place_levels(WALK_REPEATS, last);
      walk_place_sweep(last, last);
      walk_wait_until(last + 400);
      env.drain_and_check();
      walk_check_formats('{0, 1}, "walk corners");

      walk_records(first, rows);
      $display("walk corners: %0d singles with the correction on", rows.size());
      if (rows.size() == 0) env.fail("walk corners: no single in the second run");
      walk_classify(rows, 1);
      walk_require('{WALK_CASE_BELOW, WALK_CASE_PAST, WALK_CASE_SHIFT0, WALK_CASE_SHIFT15,
                     WALK_CASE_F_ZERO, WALK_CASE_F_MAX, WALK_CASE_NEGATIVE_D,
                     WALK_CASE_SATURATED, WALK_CASE_SLOPE_TIE, WALK_CASE_TIME_TIE,
                     WALK_CASE_OFF}, "walk corners");
    endtask

    // =========================================================================
    // Registers and table rules
    // =========================================================================
    // A WALK_CTRL write and a table access, both refused, with nothing changed
    task walk_refused(bit enabled, string when);
      bit [31:0] before_addr;
      bit [31:0] after_addr;
      bit [31:0] status;
      env.apb.write(REG_TBL_SEL, 32'(TBL_WALK));
      env.apb.write(REG_TBL_ADDR, 32'd5);
      env.apb.write(REG_WALK_CTRL, 32'(!enabled), 1);
      env.apb.write(REG_WALK_CTRL, 32'(enabled), 1);
      walk_expect_ctrl(enabled, $sformatf("after writes refused %s", when));
      walk_hits[WALK_CASE_CTRL_REFUSED]++;
      env.apb.read(REG_TBL_ADDR, before_addr);
      env.apb.write(REG_TBL_DATA, 32'h1234_5678, 1);
      env.apb.read(REG_TBL_DATA, status, 1);
      env.apb.read(REG_TBL_ADDR, after_addr);
      if (after_addr != before_addr) begin
        env.fail($sformatf("walk: refused table accesses %s moved TBL_ADDR from %0d to %0d", when,
                           before_addr, after_addr));
      end
      walk_hits[WALK_CASE_TABLE_REFUSED]++;

      // the refusals count only if the block was still busy after them
      env.apb.read(REG_STATUS, status);
      if (status[STATUS_IDLE]) begin
        env.fail($sformatf("walk: STATUS.IDLE set just after the refused accesses %s", when));
      end
    endtask

    task test_walk_registers();
      int written[$];
      int seen[$];
      bit [31:0] value;
      bit [31:0] word;

      imports(1, 8'h01);
      knobs.walk_render = 1;
      knobs.walk_en     = 0;
      env.bring_up();
      walk_expect_ctrl(0, "after reset");

      // every segment word and descriptor, the descriptor's unused bits written as ones
      for (int a = 0; a < TBL_WALK_SIZE; a++) begin
        word = $urandom;
        if (a >= TBL_WALK_DESC_BASE) word |= ~WALK_DESC_MASK;
        written.push_back(int'(word));
        env.write_walk_word(a, word);
      end
      for (int a = 0; a < TBL_WALK_SIZE; a++) begin
        env.read_walk_word(a, value);
        seen.push_back(int'(value));
      end
      walk_compare_table(seen, written, "one word at a time");
      walk_read_table(seen);
      walk_compare_table(seen, written, "in one burst");

      // the last descriptor, then the address past the table
      env.apb.write(REG_TBL_SEL, 32'(TBL_WALK));
      env.apb.write(REG_TBL_ADDR, 32'(TBL_WALK_SIZE - 1));
      env.apb.read(REG_TBL_DATA, value);
      env.apb.read(REG_TBL_ADDR, value);
      if (value != 32'(TBL_WALK_SIZE)) begin
        env.fail($sformatf("walk: TBL_ADDR %0d after reading the last descriptor", value));
      end
      env.apb.read(REG_TBL_DATA, value, 1);
      check_refused("WALK", TBL_WALK, TBL_WALK_SIZE);
      check_refused("WALK", TBL_WALK, 16'hffff);

      // written at idle, read back at any time
      env.set_walk(1);
      walk_expect_ctrl(1, "after the write at idle");
      env.set_walk(0);
      walk_expect_ctrl(0, "after the clear at idle");
      env.load_walk_curves();
      env.set_walk(1);

      // refused while running, with traffic that the model checks
      env.set_run(1);
      fork
        env.run_traffic(int'(40 * CLOCKS_PER_US));
        begin
          repeat (int'(10 * CLOCKS_PER_US)) @(posedge vif.clk);
          walk_refused(1, "while running");
          walk_expect_ctrl(1, "while running");
        end
      join
      walk_stop();

      // refused while a flood clear runs with RUN clear
      env.reg_write(REG_CMD, 32'(1) << CMD_FLOOD_CLEAR);
      walk_refused(1, "in a flood clear");
      env.wait_idle();
      walk_expect_ctrl(1, "after the flood clear");
      walk_read_table(seen);
      written.delete();
      for (int a = 0; a < TBL_WALK_SIZE; a++) written.push_back(int'(env.mcfg.walk_read(a)));
      walk_compare_table(seen, written, "after the refused writes");

      // the run against the model, with the same setting
      env.set_run(1);
      env.run_traffic(int'(30 * CLOCKS_PER_US));
      env.drain_and_check();
      walk_check_formats('{1, 1}, "walk registers");
      walk_require('{WALK_CASE_CTRL_REFUSED, WALK_CASE_TABLE_REFUSED}, "walk registers");
    endtask

    // Runs with WALK_EN set, clear and set again. Between runs RUN falls, the block drains
    // to idle, WALK_EN is written and RUN rises again.
    task test_walk_back_to_back();
      localparam int RUN_US = 30;
      bit settings[3] = '{1, 0, 1};
      walk_record_t rows[$];
      int first;

      imports(1, 8'h01);
      knobs.walk_render = 1;
      knobs.walk_en     = 1;
      env.bring_up();
      walk_take_mirror();
      first = 0;
      foreach (settings[r]) begin
        env.set_walk(settings[r]);
        walk_expect_ctrl(settings[r], $sformatf("before run %0d", r));
        env.set_run(1);
        env.run_traffic(int'(RUN_US * CLOCKS_PER_US));
        if (r < 2) begin
          walk_stop();
          env.model.join_ready();
          walk_records(first, rows);
          walk_classify(rows, settings[r]);
          $display("walk back to back: run %0d, WALK_EN %0d, %0d singles", r, settings[r],
                   rows.size());
          if (rows.size() == 0) env.fail($sformatf("walk back to back: no single in run %0d", r));
          first = env.model.records.size();
        end
      end
      env.drain_and_check();
      walk_records(first, rows);
      walk_classify(rows, 1);
      walk_check_formats('{1, 0, 1}, "walk back to back");
      walk_require('{WALK_CASE_OFF}, "walk back to back");
    endtask

    // =========================================================================
    // Reset and state
    // =========================================================================
    // Reset in mid-run with WALK_EN set. WALK_EN reads clear in the first access after
    // reset, the table keeps every word, and a run with WALK_EN set again and the table
    // not rewritten matches the model.
    task test_walk_reset();
      int kept[$];
      int seen[$];
      int written[$];

      imports(1, 8'h01);
      knobs.walk_render = 1;
      knobs.walk_en     = 1;
      env.bring_up();
      walk_take_mirror();
      walk_read_table(kept);
      foreach (kept[a]) written.push_back(int'(env.mcfg.walk_read(a)));
      walk_compare_table(kept, written, "after loading");
      env.set_run(1);
      fork
        env.run_traffic(int'(30 * CLOCKS_PER_US));
      join_none
      repeat (int'(15 * CLOCKS_PER_US)) @(posedge vif.clk);
      hold_reset();

      // reset ends between edges so that the first clock carries the setup phase
      @(negedge vif.clk);
      vif.rst_n   = 1'b1;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'h0;
      vif.paddr   = REG_WALK_CTRL;
      vif.now_offset = -longint'(vif.cycle) - 1;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      if (vif.pslverr !== 1'b0 || vif.prdata !== 32'd0) begin
        env.fail($sformatf("WALK_CTRL reads 0x%08h with PSLVERR %b in the first transfer after reset",
                           vif.prdata, vif.pslverr));
      end
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      env.check_time();

      // the table after the clearing pass, word for word
      repeat (int'(16 * CLOCKS_PER_US)) @(posedge vif.clk);
      env.wait_idle();
      walk_expect_ctrl(0, "after reset");
      walk_read_table(seen);
      walk_compare_table(seen, written, "after reset");

      env.configure();
      env.set_walk(1);
      env.set_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      env.drain_and_check();
      walk_check_formats('{1}, "walk reset");
    endtask

    // From random state with WALK_EN clear and the table never loaded, walk rendered
    task test_walk_random_state();
      walk_record_t rows[$];
      imports(1, 8'h01);
      knobs.walk_render = 1;
      knobs.walk_en     = 0;
      env.bring_up();
      walk_expect_ctrl(0, "after reset from random state");
      env.set_run(1);
      env.run_traffic(int'(40 * CLOCKS_PER_US));
      env.drain_and_check();
      walk_records(0, rows);
      walk_classify(rows, 0);
      walk_check_formats('{0}, "walk random state");
      walk_require('{WALK_CASE_OFF}, "walk random state");
    endtask

    // From random state with walk rendered and a random table, runs with WALK_EN clear,
    // set and clear again. The walk registers start from whatever state they were given
    // and keep the last walk record's values into the third run, where neither may reach
    // a timestamp.
    task test_walk_off_random_state();
      localparam int RUN_US = 60;
      bit settings[3] = '{0, 1, 0};
      walk_record_t rows[$];
      int first;

      imports(1, 8'h01);
      knobs.walk_render = 1;
      knobs.walk_en     = 0;
      env.bring_up();
      walk_expect_ctrl(0, "after reset from random state");
      for (int a = 0; a < TBL_WALK_SIZE; a++) env.write_walk_word(a, $urandom);
      walk_take_mirror();

      first = 0;
      foreach (settings[r]) begin
        env.set_walk(settings[r]);
        walk_expect_ctrl(settings[r], $sformatf("before run %0d", r));
        env.set_run(1);
        env.run_traffic(int'(RUN_US * CLOCKS_PER_US));
        if (r < 2) begin
          walk_stop();
          env.model.join_ready();
          walk_records(first, rows);
          walk_classify(rows, settings[r]);
          $display("walk off from random state: run %0d, WALK_EN %0d, %0d singles", r, settings[r],
                   rows.size());
          if (rows.size() == 0) env.fail($sformatf("walk off from random state: no single in run %0d", r));
          first = env.model.records.size();
        end
      end
      env.drain_and_check();
      walk_records(first, rows);
      walk_classify(rows, 0);
      walk_check_formats('{0, 1, 0}, "walk off from random state");
      walk_require('{WALK_CASE_OFF}, "walk off from random state");
    endtask

    // =========================================================================
    // Load
    // =========================================================================
    task test_walk_rated(int microseconds);
      walk_record_t rows[$];
      imports(8, 8'hff);
      knobs.local_rate_khz  = 4000;
      knobs.import_rate_khz = 3600;
      knobs.pileup_percent  = 2;
      knobs.wm_cadence      = 300;
      knobs.walk_render     = 1;
      knobs.walk_en         = 1;
      env.bring_up();
      walk_take_mirror();
      walk_expect_ctrl(1, "after bring-up");
      env.set_run(1);
      env.run_traffic(int'(microseconds * CLOCKS_PER_US));
      env.allow_losses = 1;
      env.drain_and_check();
      $display("walk rated load: late %0d, queue overflow %0d, stale %0d, local overflow %0d",
               env.counters[CNT_SORT_LATE], env.counters[CNT_QUEUE_OVF],
               env.counters[CNT_STALE], env.counters[CNT_LOCAL_OVF]);
      if (env.counters[CNT_SORT_LATE] != 0) env.fail("late singles at rated load with walk");
      if (env.counters[CNT_QUEUE_OVF] + env.counters[CNT_STALE] +
          env.counters[CNT_LOCAL_OVF] != 0) begin
        env.fail("losses beyond counted pile-up rejects at rated load with walk");
      end
      $display("walk rated load: %0d triggers and %0d import singles in %0d us",
               env.counters[CNT_TRIGGERS], env.counters[CNT_IMPORT_SINGLES], microseconds);
      measure_latency();
      walk_records(0, rows);
      walk_classify(rows, 1);
      walk_check_formats('{1}, "walk rated load");
    endtask

    // Scatter recovery with the curves of every block cut into segments of 512 over
    // the partial band, so that partials fall on both sides of each edge and a join
    // compares times corrected by different segments.
    localparam int WALK_ICS_SHIFT = 9;
    localparam int WALK_ICS_BASE  = 512;
    localparam int WALK_ICS_NEAR  = 64;

    // full-energy pacing photons, clocks
    localparam int  WALK_PACE_SPACING = 256;
    localparam int  WALK_PACE_START   = 512;
    localparam int  WALK_PACE_LEAD    = 224;
    localparam int  WALK_PACE_TAIL    = 512;
    localparam int  WALK_PACE_GUARD   = 16;
    localparam int  WALK_PACE_LOOK    = 1024;
    localparam real WALK_PACE_KEV     = 511.0;

    // Block with no deposit within the pile-up length and a guard of t, or -1. Every
    // deposit in that reach is already made, because the scanner runs 400 clocks ahead
    // in steps of 32 and the photon is placed at most WALK_PACE_LEAD ahead.
    function int walk_pace_block(longint unsigned t);
      longint unsigned t_fx;
      longint reach;
      longint gap;
      bit busy[NUM_BLOCKS];
      int first;
      t_fx  = t << FRAC_W;
      reach = longint'(STROBE_PERIOD * env.mcfg.pileup_len + WALK_PACE_GUARD) << FRAC_W;
      foreach (busy[b]) busy[b] = 0;
      for (int k = env.scanner.deposits.size() - 1; k >= 0; k--) begin
        gap = time_diff(env.scanner.deposits[k].t_fx, t_fx);
        if (gap < -(longint'(WALK_PACE_LOOK) << FRAC_W)) break;
        if (gap > -reach && gap < reach) busy[env.scanner.deposits[k].block] = 1;
      end
      first = $urandom_range(0, NUM_BLOCKS - 1);
      for (int n = 0; n < NUM_BLOCKS; n++) begin
        if (!busy[(first + n) % NUM_BLOCKS]) return (first + n) % NUM_BLOCKS;
      end
      return -1;
    endfunction

    // Pacing runs WALK_PACE_TAIL clocks past the traffic, as the scanner's last photons
    // fall up to 400 clocks after it stops.
    task walk_pace(int clocks, output int placed, output int skipped);
      longint unsigned t;
      longint unsigned stop;
      int block;
      placed  = 0;
      skipped = 0;
      t       = vif.now + WALK_PACE_START;
      stop    = vif.now + longint'(clocks + WALK_PACE_TAIL);
      while (coarse_diff(stop, t) > 0) begin
        while (coarse_diff(t, vif.now) > WALK_PACE_LEAD) @(posedge vif.clk);
        block = walk_pace_block(t);
        if (block < 0) begin
          skipped++;
        end else begin
          photon(block, $urandom_range(0, (1 << XTAL_W) - 1), WALK_PACE_KEV, t,
                 $urandom_range(0, (1 << FRAC_W) - 1));
          placed++;
        end
        t += WALK_PACE_SPACING;
      end
    endtask

    task test_walk_ics_edges();
      walk_record_t rows[$];
      walk_point_t p;
      int w[WALK_SEGS];
      int d[WALK_SEGS];
      int under[WALK_SEGS];
      int over[WALK_SEGS];
      int edges;
      int recovered;
      int paced;
      int skipped;

      imports(1, 8'h01);
      knobs.local_rate_khz  = 2000;
      knobs.scatter_percent = SCATTER_PERCENT;
      knobs.walk_render     = 1;
      knobs.walk_en         = 0;
      recovery_knobs(1);
      env.bring_up();
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        walk_rendered(b, WALK_ICS_BASE, WALK_ICS_SHIFT, w, d);
        walk_load_block(b, WALK_ICS_BASE, WALK_ICS_SHIFT, w, d);
      end
      env.set_walk(1);
      env.set_run(1);

      // The model cannot tell whether an entry that reaches the sorter about the
      // release of a partial is held for its pair check. Pacing photons keep the entry
      // behind every partial well ahead of that release, as a gap of the random
      // traffic alone would now and then reach the sorter latency.
      fork
        env.run_traffic(int'(100 * CLOCKS_PER_US));
        walk_pace(int'(100 * CLOCKS_PER_US), paced, skipped);
      join
      $display("walk recovery: %0d pacing photons, %0d skipped for pile-up", paced, skipped);
      env.drain_and_check();
      walk_check_formats('{1}, "walk recovery");

      // a run whose sorter output the model gave up on compares no corrected time
      if (env.model.unknown.size() > 0) begin
        env.fail("walk recovery: sorter output not predicted, so no exported time was compared");
      end

      // partials just under and just over each interior edge
      walk_records(0, rows);
      walk_classify(rows, 1);
      foreach (under[k]) begin
        under[k] = 0;
        over[k]  = 0;
      end
      foreach (rows[i]) begin
        if (rows[i].energy >= env.mcfg.e_low) continue;
        p = walk_point(rows[i].block, rows[i].walk_sum);
        if (p.below || p.past) continue;
        if (p.k < WALK_SEGS - 1 &&
            p.f >= longint'((1 << WALK_ICS_SHIFT) - WALK_ICS_NEAR) * WALK_SUM_ONE) begin
          under[p.k+1]++;
        end
        if (p.k > 0 && p.f < longint'(WALK_ICS_NEAR) * WALK_SUM_ONE) over[p.k]++;
      end
      edges = 0;
      for (int k = 1; k < WALK_SEGS; k++) begin
        if (under[k] > 0 && over[k] > 0) edges++;
        if (under[k] + over[k] > 0) begin
          $display("walk recovery: edge %2d at S %5d, %0d partials under and %0d over", k,
                   WALK_ICS_BASE + (k << WALK_ICS_SHIFT), under[k], over[k]);
        end
      end
      recovered = int'(env.counters[CNT_ICS_RECOVERED]);
      $display("walk recovery: %0d edges with partials on both sides, ICS_RECOVERED %0d", edges,
               recovered);
      if (edges == 0) env.fail("walk recovery: no segment edge with partials on both sides");
      if (recovered == 0) env.fail("walk recovery: no single recovered");
      walk_require('{WALK_CASE_PARTIAL}, "walk recovery");
    endtask
