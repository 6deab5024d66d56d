// =============================================================================
// brg_tb_walk_model_tests.svh : time-walk tests against the model
// =============================================================================

    // =========================================================================
    // Time walk
    // =========================================================================
    localparam int  WALK_PHOTONS       = 2400;
    localparam int  WALK_SPACING       = 60;
    localparam int  WALK_LEAD          = 400;
    localparam real WALK_PEAK_SHARE    = 0.3;
    localparam real WALK_DRAW_LOW      = 55.0;
    localparam real WALK_DRAW_HIGH     = 600.0;
    localparam int  WALK_CELL_MIN      = 8;
    localparam int  WALK_SEGMENTS_MIN  = 8;
    localparam real WALK_MATCHED_MIN   = 0.95;
    localparam real WALK_SIGMAS        = 3.0;
    localparam int  WALK_E_LOW         = 250;
    localparam int  WALK_SHIFT_BLOCK   = 5;
    localparam int  WALK_SHIFT_SLOT    = 7;
    localparam int  WALK_EDGE_SPAN     = 128;
    localparam int  WALK_EDGE_SHOTS    = 4;
    localparam int  WALK_EDGE_SPACING  = 60;
    localparam int  WALK_ACCURACY_US   = 100;

    // Timestamp bound with WALK_EN set: the final rounding, the fine table and the
    // rounding of WALK16, plus the segment's rise times the walk sum's 1/128 of a unit.
    // The node rounding of a fitted curve (up to 0.5) is not added, because the final
    // rounding averages to about 1/32 over a segment's hits.
    localparam real WALK_ROUNDING_BOUND = 0.5 + 1.0 / 16.0 + 1.0 / 32.0;
    localparam real WALK_SUM_ERROR      = 1.0 / 128.0;
    localparam real WALK_OFF_BOUND      = 9.0 / 16.0;
    localparam int  WALK_RISE_LIMIT     = 48;

    // With WALK_EN clear, the mean residual of every populated segment must equal the
    // mean walk rendered on its hits within WALK_OFF_BOUND plus three standard errors,
    // and in some segment of every block it must exceed that segment's bound plus three
    // standard errors by this many fraction units (203 ps).
    localparam real WALK_OFF_MARGIN    = 300.0;

    // directed curves of the accuracy test
    localparam int  WALK_STEEP_BLOCK   = 5;
    localparam int  WALK_STEEP_SHIFT   = 4;
    localparam int  WALK_STEEP_RISE    = 8;
    localparam int  WALK_STEEP_MIN     = 4;
    localparam int  WALK_EXACT_BLOCK   = 4;
    localparam int  WALK_EXACT_SLOT    = 6;
    localparam int  WALK_EXACT_SHIFT   = 4;
    localparam int  WALK_EXACT_RISE    = -8;
    localparam int  WALK_EXACT_LIFT    = 64;
    localparam int  WALK_EXACT_MIN     = 6;

    // Photons aimed at the lowest 16 units of S of the two directed curves. A block's
    // S lands a few tens of units above the noise-free aim, so the aim is spread over
    // WALK_DIRECTED_SPAN on either side. Each block takes one photon every 240 clocks,
    // past the pile-up length.
    localparam int  WALK_DIRECTED_PHOTONS = 128;
    localparam int  WALK_DIRECTED_SPACING = 120;
    localparam int  WALK_DIRECTED_CENTRE  = 8;
    localparam real WALK_DIRECTED_SPAN    = 80.0;

    // Timing noise of one hit: the rendered jitter, the 32-unit TDC code and the 9-unit
    // ripple of the scanner's fine values. A segment's standard error is never taken
    // below this noise over its count, because a handful of hits can show a small
    // spread by chance.
    localparam real WALK_TDC_BIN       = 32.0;
    localparam real WALK_FINE_RIPPLE   = 9.0;

    // Residuals with scatter recovery. Singles keep energies from E_LOW (about 359 keV)
    // up, so they populate only the four or five segments above it. A recovered single is
    // held to its own allowance, which takes the sum noise at WALK_ICS_SIGMAS rather
    // than three, because several hundred singles are compared one by one.
    localparam real WALK_ICS_SHARE         = 0.3;
    localparam int  WALK_ICS_SPACING       = 72;
    localparam int  WALK_ICS_STRIDE        = 3;
    localparam int  WALK_ICS_SEGMENTS_MIN  = 4;
    localparam int  WALK_ICS_RECOVERED_MIN = 100;
    localparam real WALK_ICS_SIGMAS        = 4.0;

    task walk_model_tests(string name, output bit known);
      known = 1;
      case (name)
        "walk_accuracy":     test_walk_accuracy();
        "walk_residual":     test_walk_residual(1, -1);
        "walk_residual_off": test_walk_residual(0, -1);
        "walk_kernel_shift": test_walk_residual(1, WALK_SHIFT_BLOCK);
        "walk_residual_ics": test_walk_residual_ics();
        default: known = 0;
      endcase
    endtask

    typedef struct {
      int  count;
      real sum;
      real square;
      real walk;
    } walk_cell_t;

    // ---- helpers -----------------------------------------------------------------
    function real walk_segment_width(int b);
      return real'(longint'(1) << env.mcfg.walk_shift(b));
    endfunction

    // Largest distance between the rendered curve and its chord over segment k, from
    // the curvature at the segment's start, where it is largest for a / sqrt(S) + c,
    // plus the timestamp bound of the segment.
    function real walk_bound(int b, int k);
      real h;
      real d;
      real start;
      real curvature;
      real rise;
      h     = walk_segment_width(b);
      rise  = real'(env.mcfg.walk_rise(b, k));
      if (rise < 0.0) rise = -rise;
      d     = (h / 8.0 < 1.0) ? 1.0 : h / 8.0;
      start = real'(env.mcfg.walk_base(b)) + real'(k) * h;
      if (start < d + 1.0) start = d + 1.0;
      curvature = (env.scanner.walk_fraction(b, start + d) - 2.0 * env.scanner.walk_fraction(b, start) +
                   env.scanner.walk_fraction(b, start - d)) / (d * d);
      if (curvature < 0.0) curvature = -curvature;
      return h * h / 8.0 * curvature + WALK_ROUNDING_BOUND + rise / h * WALK_SUM_ERROR;
    endfunction

    // The bound holds for continuous curves that rise at most WALK_RISE_LIMIT LSB per
    // unit of S, so a loaded table outside these conditions fails the test.
    function void check_walk_conditions(string label);
      longint limit;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        limit = longint'(WALK_RISE_LIMIT) << env.mcfg.walk_shift(b);
        for (int k = 0; k < WALK_SEGS; k++) begin
          if (longint'(env.mcfg.walk_rise(b, k)) > limit || longint'(env.mcfg.walk_rise(b, k)) < -limit) begin
            env.fail($sformatf("%s: block %0d segment %0d rises %0d over 2^%0d units of S", label, b, k,
                               env.mcfg.walk_rise(b, k), env.mcfg.walk_shift(b)));
          end
          if (k < WALK_SEGS - 1 &&
              env.mcfg.walk_start(b, k + 1) != env.mcfg.walk_start(b, k) + env.mcfg.walk_rise(b, k)) begin
            env.fail($sformatf("%s: block %0d curve steps between segments %0d and %0d", label, b, k,
                               k + 1));
          end
        end
      end
    endfunction

    // half-width of the band aimed at each side of a segment edge
    function real walk_edge_span(int b);
      real span;
      span = real'(WALK_EDGE_SPAN);
      if (span > walk_segment_width(b) / 2.0) span = walk_segment_width(b) / 2.0;
      return span;
    endfunction

    // segment of a predicted sum, -1 below the first and WALK_SEGS past the last
    function int walk_segment_of(int b, real sum);
      real u;
      u = sum - real'(env.mcfg.walk_base(b));
      if (u < 0.0) return -1;
      if (u >= real'(WALK_SEGS) * walk_segment_width(b)) return WALK_SEGS;
      return int'($floor(u / walk_segment_width(b)));
    endfunction

    function void print_walk_cases(string label);
      string line;
      line = "";
      foreach (env.model.match.walk_cases[name]) begin
        line = {line, $sformatf(" %s %0d", name, env.model.match.walk_cases[name])};
      end
      $display("%s: model singles by case:%s", label, (line == "") ? " none" : line);
    endfunction

    // photons of the residual tests, one every WALK_SPACING clocks in turn over the blocks
    task walk_photons(int count);
      int  b;
      real kev;
      longint unsigned t_fx;
      for (int i = 0; i < count; i++) begin
        repeat (WALK_SPACING) @(posedge vif.clk);
        b = i % NUM_BLOCKS;
        if (uniform() < WALK_PEAK_SHARE) kev = 511.0 * (1.0 + 0.05 * gaussian());
        else kev = WALK_DRAW_LOW + (WALK_DRAW_HIGH - WALK_DRAW_LOW) * uniform();
        t_fx = ((vif.now + WALK_LEAD) << FRAC_W) + longint'($urandom_range(0, 4095));
        env.scanner.add_local(b, $urandom_range(0, 255), kev, t_fx, 4);
      end
    endtask

    // Photons of the residual test with recovery, a share of them photopeak photons that
    // leave a Compton deposit in an adjacent block. Blocks are visited in steps of three,
    // so that a block sees its own photons and the deposits scattered from both sides at
    // least two slots apart (144 clocks), past the pile-up length of 32 samples.
    task walk_scatter_photons(int count);
      int  b;
      real kev;
      longint unsigned t_fx;
      for (int i = 0; i < count; i++) begin
        repeat (WALK_ICS_SPACING) @(posedge vif.clk);
        b    = (WALK_ICS_STRIDE * i) % NUM_BLOCKS;
        t_fx = ((vif.now + WALK_LEAD) << FRAC_W) + longint'($urandom_range(0, 4095));
        if (uniform() < WALK_ICS_SHARE) begin
          env.scanner.add_scatter(b, $urandom_range(0, 255), 511.0 * (1.0 + 0.05 * gaussian()), t_fx);
          continue;
        end
        if (uniform() < WALK_PEAK_SHARE) kev = 511.0 * (1.0 + 0.05 * gaussian());
        else kev = WALK_DRAW_LOW + (WALK_DRAW_HIGH - WALK_DRAW_LOW) * uniform();
        env.scanner.add_local(b, $urandom_range(0, 255), kev, t_fx, 4);
      end
    endtask

    // ---- residuals ---------------------------------------------------------------
    // Every rendered hit is found among the exported singles by block and a time within
    // 8 periods. The crystal is not compared, because the block may place a small pulse
    // in a neighbouring crystal. The residual is the timestamp plus the skew of the
    // crystal the block found, less the true interaction time. Segments are taken from
    // the scanner's S. A recovered single carries the earlier of two corrected times
    // under the crystal of the larger deposit, which may sit in the other block, so
    // recovered singles and the two hits of each are left out. With partials in the
    // run, an unpaired partial leaves no single, so the share of hits found is taken
    // over the exported singles instead.
    function void walk_residuals(string label, bit enable, int shift_block,
                                 int segments_min = WALK_SEGMENTS_MIN, bit partials = 0);
      longint     seen[int][$];
      int         seen_crystal[int][$];
      int         crystal;
      walk_cell_t cells[NUM_BLOCKS][WALK_SEGS];
      int         below;
      int         past;
      int         matched;
      int         unmatched;
      int         key;
      int         k;
      int         populated;
      int         widest;
      real        excess;
      real        largest;
      longint     ts;
      real        r;
      real        mean;
      real        se;
      real        walk;
      real        bound;
      real        deviation;
      real        noise;
      bit         found;
      bit         recovered_ts[longint];
      int         recovered;
      int         kept;
      int         expected;

      foreach (env.model.local_q[i]) begin
        if (env.model.local_q[i].recovered) recovered_ts[longint'(env.model.local_q[i].ts)] = 1;
      end
      recovered = 0;
      kept      = 0;
      foreach (env.exp.beats[i]) begin
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_SINGLE) continue;
        if (recovered_ts.exists(longint'(env.exp.beats[i][TIME_W-1:0]))) begin
          recovered++;
          continue;
        end
        kept++;
        key = int'(env.exp.beats[i][LINK_CRYSTAL_LSB+XTAL_W+:BLOCK_W]);
        seen[key].push_back(longint'(env.exp.beats[i][TIME_W-1:0]));
        seen_crystal[key].push_back(int'(env.exp.beats[i][LINK_CRYSTAL_LSB+:XTAL_W]));
      end
      foreach (cells[b, n]) cells[b][n] = '{0, 0.0, 0.0, 0.0};
      noise = $sqrt((knobs.walk_jitter_ps / PS_PER_FRACTION) ** 2 + WALK_TDC_BIN ** 2 / 12.0 +
                    WALK_FINE_RIPPLE ** 2 / 2.0);
      below     = 0;
      past      = 0;
      matched   = 0;
      unmatched = 0;

      foreach (env.scanner.walk_hits[i]) begin
        walk_hit_t h;
        h     = env.scanner.walk_hits[i];
        key   = h.block;
        found = 0;
        if (seen.exists(key)) begin
          foreach (seen[key][j]) begin
            if (time_diff(longint'(seen[key][j]), h.t_fx) < 8 * 4096 &&
                time_diff(longint'(seen[key][j]), h.t_fx) > -8 * 4096) begin
              ts      = seen[key][j];
              crystal = seen_crystal[key][j];
              found   = 1;
              seen[key].delete(j);
              seen_crystal[key].delete(j);
              break;
            end
          end
        end
        if (!found) begin
          unmatched++;
          continue;
        end
        matched++;
        r = real'(time_diff(ts, h.t_fx) + env.scanner.skew_entry(h.block, crystal));
        k = walk_segment_of(h.block, h.sum);
        if (k < 0) begin
          below++;
          continue;
        end
        if (k >= WALK_SEGS) begin
          past++;
          continue;
        end
        cells[h.block][k].count++;
        cells[h.block][k].sum    += r;
        cells[h.block][k].square += r * r;
        cells[h.block][k].walk   += h.walk_fx;
      end

      expected = partials ? kept : env.scanner.walk_hits.size() - 2 * recovered;
      $display("%s: %0d hits rendered, %0d recovered singles left out, %0d hits found among the exported singles, %0d not found, %0d below the first segment, %0d past the last",
               label, env.scanner.walk_hits.size(), recovered, matched, unmatched, below, past);
      if (expected <= 0 || real'(matched) < WALK_MATCHED_MIN * real'(expected)) begin
        env.fail($sformatf("%s: fewer than %.0f%% of the %s found", label, 100.0 * WALK_MATCHED_MIN,
                           partials ? "exported singles matched to rendered hits" :
                                      "rendered hits found as singles"));
      end

      $display("%s: timing noise of one hit %.2f fraction units", label, noise);
      $display("%s: block segment count mean_residual std_error bound mean_walk (fraction units)", label);
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        populated = 0;
        widest    = -1;
        largest   = 0.0;
        $display("%s: block %0d WALK_BASE %0d WALK_SHIFT %0d%s", label, b, env.mcfg.walk_base(b),
                 env.mcfg.walk_shift(b), (b == shift_block) ? ", kernel output shift +2" : "");
        for (int n = 0; n < WALK_SEGS; n++) begin
          if (cells[b][n].count < WALK_CELL_MIN) continue;
          populated++;
          mean  = cells[b][n].sum / cells[b][n].count;
          se    = $sqrt((cells[b][n].square / cells[b][n].count - mean * mean) *
                        cells[b][n].count / (cells[b][n].count - 1) / cells[b][n].count);
          if (se < noise / $sqrt(real'(cells[b][n].count))) se = noise / $sqrt(real'(cells[b][n].count));
          walk  = cells[b][n].walk / cells[b][n].count;
          bound = walk_bound(b, n);
          $display("%s: %0d %2d %4d %9.2f %7.2f %8.2f %9.2f", label, b, n, cells[b][n].count, mean,
                   se, bound, walk);
          if (enable && (mean > bound + WALK_SIGMAS * se || mean < -bound - WALK_SIGMAS * se)) begin
            env.fail($sformatf("%s: block %0d segment %0d mean residual %.2f outside %.2f + 3 x %.2f",
                               label, b, n, mean, bound, se));
          end
          deviation = mean - walk;
          if (!enable && (deviation > WALK_OFF_BOUND + WALK_SIGMAS * se ||
                          deviation < -WALK_OFF_BOUND - WALK_SIGMAS * se)) begin
            env.fail($sformatf("%s: block %0d segment %0d mean residual %.2f is not the rendered walk %.2f",
                               label, b, n, mean, walk));
          end
          excess = mean - bound - WALK_SIGMAS * se;
          if (widest < 0 || excess > largest) begin
            widest  = n;
            largest = excess;
          end
        end
        if (!enable && widest >= 0) begin
          $display("%s: block %0d uncorrected walk exceeds the bound by %.2f in segment %0d (margin %.0f)",
                   label, b, largest, widest, WALK_OFF_MARGIN);
          if (largest <= WALK_OFF_MARGIN) begin
            env.fail($sformatf("%s: block %0d shows no segment above its bound by %.0f", label, b,
                               WALK_OFF_MARGIN));
          end
        end
        if (populated < segments_min) begin
          env.fail($sformatf("%s: block %0d has %0d populated segments, %0d needed", label, b,
                             populated, segments_min));
        end
      end
    endfunction

    // ---- recovered singles ---------------------------------------------------------
    // walk sum noise of one block
    function real walk_sum_noise(int b);
      int  slot;
      real taps;
      slot = env.mcfg.block_kernel[b];
      taps = 0.0;
      for (int k = 0; k < env.mcfg.kernel_len(slot); k++) begin
        taps += real'(env.mcfg.tap(slot, k)) ** 2;
      end
      return 2.0 * $sqrt(knobs.noise_sigma ** 2 + 1.0 / 12.0) * $sqrt(taps) /
             real'(longint'(1) << env.mcfg.kernel_shift(slot));
    endfunction

    // Allowance of one partial: the bound of its segment or of the steeper one below,
    // which a noisy sum can reach, the TDC code and fine ripple, and the sum noise
    // through the slope of the rendered walk.
    function real walk_hit_allowance(int b, int k, real sum);
      real bound;
      real slope;
      bound = walk_bound(b, k);
      if (k > 0 && walk_bound(b, k - 1) > bound) bound = walk_bound(b, k - 1);
      slope = (env.scanner.walk_fraction(b, sum + 1.0) - env.scanner.walk_fraction(b, sum - 1.0)) / 2.0;
      if (slope < 0.0) slope = -slope;
      return bound + WALK_TDC_BIN / 2.0 + WALK_FINE_RIPPLE + WALK_ICS_SIGMAS * slope * walk_sum_noise(b);
    endfunction

    // rendered hit of a partial, by block and the nearest true time within 8 periods
    function int walk_hit_of(m_single_t partial);
      int     b;
      int     best;
      longint gap;
      longint nearest;
      b    = (partial.crystal >> XTAL_W) & ((1 << BLOCK_W) - 1);
      best = -1;
      foreach (env.scanner.walk_hits[j]) begin
        if (env.scanner.walk_hits[j].block != b) continue;
        gap = time_diff(partial.ts, env.scanner.walk_hits[j].t_fx);
        if (gap < 0) gap = -gap;
        if (gap >= 8 * 4096) continue;
        if (best < 0 || gap < nearest) begin
          best    = j;
          nearest = gap;
        end
      end
      return best;
    endfunction

    // A recovered single leaves at the earlier of the two corrected times of its
    // partials. The reference of each partial is its rendered hit time less the rendered
    // walk and the SKEW of the crystal the block found, so the jitter of both hits is in
    // the reference and the earlier reference carries no bias. The TDC error of either
    // hit can swap which of the two is earlier, so the single is held to the larger
    // allowance of the two.
    function void walk_recovered(string label);
      int         at_ts[longint];
      m_single_t  by_id[int];
      m_single_t  single;
      m_single_t  partial;
      walk_hit_t  h;
      longint     ts;
      int         left_out;
      int         checked;
      int         outside;
      int         hit;
      int         id;
      int         b;
      int         k;
      int         xtal;
      bit         usable;
      bit         have_worst;
      real        offset;
      real        r;
      real        allowance;
      real        margin;
      real        worst;
      real        true_sum;
      real        reference_sum;

      foreach (env.model.local_q[i]) begin
        if (env.model.local_q[i].recovered) at_ts[longint'(env.model.local_q[i].ts)] = i;
      end
      foreach (env.model.partials_q[i]) by_id[env.model.partials_q[i].trig_id] = env.model.partials_q[i];
      left_out      = 0;
      checked       = 0;
      outside       = 0;
      worst         = 0.0;
      have_worst    = 0;
      true_sum      = 0.0;
      reference_sum = 0.0;

      foreach (env.exp.beats[i]) begin
        if (env.exp.beats[i][LINK_TYPE_LSB+:2] != LINK_SINGLE) continue;
        ts = longint'(env.exp.beats[i][TIME_W-1:0]);
        if (!at_ts.exists(ts)) continue;
        left_out++;
        single    = env.model.local_q[at_ts[ts]];
        r         = 0.0;
        allowance = 0.0;
        usable    = 1;
        for (int n = 0; n < 2; n++) begin
          id = (n == 0) ? single.trig_id : single.partner_id;
          if (!by_id.exists(id)) begin
            env.fail($sformatf("%s: recovered single at 0x%014h has no partial of trigger %0d", label, ts, id));
            usable = 0;
            break;
          end
          partial = by_id[id];
          hit     = walk_hit_of(partial);
          if (hit < 0) begin
            env.fail($sformatf("%s: partial at 0x%014h of the recovered single at 0x%014h has no rendered hit",
                               label, partial.ts, ts));
            usable = 0;
            break;
          end
          h    = env.scanner.walk_hits[hit];
          b    = h.block;
          xtal = partial.crystal & ((1 << XTAL_W) - 1);
          k    = walk_segment_of(b, h.sum);
          if (k < 0 || k >= WALK_SEGS) begin
            usable = 0;
            break;
          end
          offset = real'(time_diff(ts, h.hit_fx)) + h.walk_fx + real'(env.scanner.skew_entry(b, xtal, partial.layer));
          if (n == 0 || offset > r) r = offset;
          if (walk_hit_allowance(b, k, h.sum) > allowance) allowance = walk_hit_allowance(b, k, h.sum);
          if (n == 0) begin
            true_sum += real'(time_diff(ts, h.t_fx)) + real'(env.scanner.skew_entry(b, xtal, partial.layer));
          end
        end
        if (!usable) begin
          outside++;
          continue;
        end
        checked++;
        reference_sum += r;
        margin = allowance - ((r < 0.0) ? -r : r);
        if (!have_worst || margin < worst) begin
          worst      = margin;
          have_worst = 1;
        end
        if (margin < 0.0) begin
          env.fail($sformatf("%s: recovered single at 0x%014h lies %.2f from the earlier reference, allowance %.2f",
                             label, ts, r, allowance));
        end
      end

      $display("%s: %0d recovered singles left out of the segment means, %0d compared with the earlier reference, %0d not compared",
               label, left_out, checked, outside);
      if (checked > 0) begin
        $display("%s: recovered singles, mean residual %.2f against the earlier reference and %.2f against the true time, smallest margin %.2f (fraction units)",
                 label, reference_sum / checked, true_sum / checked, worst);
      end
      if (left_out < WALK_ICS_RECOVERED_MIN || checked < WALK_ICS_RECOVERED_MIN) begin
        env.fail($sformatf("%s: %0d recovered singles left out and %0d compared, %0d needed", label, left_out,
                           checked, WALK_ICS_RECOVERED_MIN));
      end
    endfunction

    // ---- residual tests ------------------------------------------------------------
    // Photopeak and partial energies from 55 keV up, every deposit a single (E_LOW at
    // about 13 keV), no other local traffic. The table is loaded in both cases and only
    // WALK_EN differs, so the two runs of one seed see the same stimulus.
    task test_walk_residual(bit enable, int shift_block);
      string label;
      bit [31:0] kernels;
      label = (shift_block >= 0) ? "walk kernel shift" : enable ? "walk residual" : "walk residual off";
      imports(1, 8'h01);
      knobs.local_rate_khz = 0;
      knobs.e_low          = WALK_E_LOW;
      knobs.walk_render    = 1;
      knobs.walk_en        = 0;
      env.bring_up();
      if (shift_block >= 0) begin
        env.load_kernel(WALK_SHIFT_SLOT, KERNEL_TAPS, KERNEL_OFFSET, KERNEL_SHIFT + 2);
        kernels = {8{4'(KERNEL_SLOT)}};
        kernels[4*shift_block+:4] = 4'(WALK_SHIFT_SLOT);
        env.reg_write(REG_BLOCK_KERNEL, kernels);
      end
      env.load_walk_curves();
      check_walk_conditions(label);
      env.set_walk(enable);
      env.set_run(1);
      fork
        env.run_traffic(WALK_PHOTONS * WALK_SPACING + 2 * WALK_LEAD);
        walk_photons(WALK_PHOTONS);
      join
      env.drain_and_check();
      print_walk_cases(label);
      walk_residuals(label, enable, shift_block);
      if (shift_block >= 0 &&
          env.mcfg.walk_shift(shift_block) >= env.mcfg.walk_shift((shift_block + 1) % NUM_BLOCKS)) begin
        env.fail($sformatf("%s: block %0d fitted WALK_SHIFT %0d, not below the %0d of its neighbour",
                           label, shift_block, env.mcfg.walk_shift(shift_block),
                           env.mcfg.walk_shift((shift_block + 1) % NUM_BLOCKS)));
      end
    endtask

    // Photons as in the residual test with WALK_EN set, a share of them scattering into an
    // adjacent block, and recovery on with partials from ICS_E_LOW up to E_LOW.
    task test_walk_residual_ics();
      string label;
      label = "walk residual ics";
      imports(1, 8'h01);
      knobs.local_rate_khz = 0;
      recovery_knobs(1);
      knobs.walk_render    = 1;
      knobs.walk_en        = 0;
      env.bring_up();
      env.load_walk_curves();
      check_walk_conditions(label);
      env.set_walk(1);
      env.set_run(1);
      fork
        env.run_traffic(WALK_PHOTONS * WALK_ICS_SPACING + 2 * WALK_LEAD);
        walk_scatter_photons(WALK_PHOTONS);
      join
      env.drain_and_check();
      if (env.model.unknown.size() > 0) begin
        env.fail($sformatf("%s: sorter output not predicted, so recovered singles are not known", label));
      end
      print_walk_cases(label);
      walk_residuals(label, 1, -1, WALK_ICS_SEGMENTS_MIN, 1);
      walk_recovered(label);
    endtask

    // ---- accuracy ------------------------------------------------------------------
    // Traffic with scatter recovery and walk on, and for every block and inner segment
    // edge four photons aimed at sums spread over WALK_EDGE_SPAN on either side of it.
    // Block 7's curve starts at a fifth of its kernel's S range and block 6's ends at
    // half of it, so sums below the first and past the last segment occur. Block 5's
    // lowest segment rises 8 LSB per unit of S. Block 4 runs a kernel with output shift
    // 4, whose lanes carry exact fraction bits, under a curve of WALK_SHIFT 0 whose
    // segments all fall by 8 LSB.
    task test_walk_accuracy();
      real low;
      real high;
      int  edge_below;
      int  edge_above;
      bit [31:0] kernels;
      imports(1, 8'h01);
      knobs.scatter_percent = SCATTER_PERCENT;
      recovery_knobs(1);
      knobs.walk_render = 1;
      knobs.walk_en     = 0;
      env.bring_up();
      env.load_kernel(WALK_EXACT_SLOT, KERNEL_TAPS, KERNEL_OFFSET, WALK_EXACT_SHIFT, KERNEL_SYMMETRIC,
                      NOUT_2, KERNEL_SHIFT - WALK_EXACT_SHIFT);
      kernels = {8{4'(KERNEL_SLOT)}};
      kernels[4*WALK_EXACT_BLOCK+:4] = 4'(WALK_EXACT_SLOT);
      env.reg_write(REG_BLOCK_KERNEL, kernels);
      env.walk_sum_range(7, low, high);
      env.walk_low[7] = low + 0.2 * (high - low);
      env.walk_sum_range(6, low, high);
      env.walk_high[6] = low + 0.5 * (high - low);
      env.load_walk_curves();
      load_steep_curve(WALK_STEEP_BLOCK);
      load_exact_curve(WALK_EXACT_BLOCK);
      check_walk_conditions("walk accuracy");
      env.set_walk(1);
      env.set_run(1);
      fork
        env.run_traffic(int'(WALK_ACCURACY_US * CLOCKS_PER_US));
        begin
          walk_edge_photons();
          walk_directed_photons();
        end
      join
      env.drain_and_check();
      print_walk_cases("walk accuracy");

      // model sums near the inner segment edges, in 1/256 of a unit
      edge_below = 0;
      edge_above = 0;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        longint width;
        longint span;
        int     below_b;
        int     above_b;
        int     first_b;
        int     curve_b;
        width   = longint'(1) << (env.mcfg.walk_shift(b) + LANE_FRAC_W);
        span    = longint'(walk_edge_span(b) * 256.0);
        below_b = 0;
        above_b = 0;
        first_b = 0;
        curve_b = 0;
        foreach (env.model.match.walk_blocks[i]) begin
          longint u;
          longint f;
          if (env.model.match.walk_blocks[i] != b) continue;
          u = longint'(env.model.match.walk_sums[i]) - (longint'(env.mcfg.walk_base(b)) <<< LANE_FRAC_W);
          if (u >= 0 && u < width) first_b++;
          if (u >= 0 && u < WALK_SEGS * width) curve_b++;
          if (u < width - span || u >= WALK_SEGS * width) continue;
          f = (u + span) % width;
          if (f < span) below_b++;
          else if (f < 2 * span) above_b++;
        end
        $display("walk accuracy: block %0d, %0d singles within %.1f of an inner edge below it, %0d above, %0d in the first segment",
                 b, below_b, walk_edge_span(b), above_b, first_b);
        if (below_b == 0 || above_b == 0) begin
          env.fail($sformatf("walk accuracy: block %0d lacks singles on one side of its segment edges", b));
        end
        if (b == WALK_STEEP_BLOCK && first_b < WALK_STEEP_MIN) begin
          env.fail($sformatf("walk accuracy: %0d singles in the steep lowest segment of block %0d, %0d needed",
                             first_b, b, WALK_STEEP_MIN));
        end
        if (b == WALK_EXACT_BLOCK) begin
          $display("walk accuracy: block %0d, exact lanes at WALK_SHIFT 0 with D = %0d, %0d singles inside the curve",
                   b, WALK_EXACT_RISE, curve_b);
          if (curve_b < WALK_EXACT_MIN) begin
            env.fail($sformatf("walk accuracy: %0d singles inside the WALK_SHIFT 0 curve of block %0d, %0d needed",
                               curve_b, b, WALK_EXACT_MIN));
          end
        end
        edge_below += below_b;
        edge_above += above_b;
      end
      $display("walk accuracy: %0d singles corrected by the model, %0d and %0d near edges below and above",
               env.model.match.walked, edge_below, edge_above);
      if (!env.model.match.walk_cases.exists("below") || !env.model.match.walk_cases.exists("past")) begin
        env.fail("walk accuracy: no single below the first segment or past the last");
      end
    endtask

    // WALK_SHIFT 4 from an eighth of the block's S range up: the nodes from the second
    // on follow the rendered walk, and the lowest segment rises WALK_STEEP_RISE LSB per
    // unit of S.
    task load_steep_curve(int b);
      real low;
      real high;
      int  base;
      int  node[WALK_SEGS+1];
      int  start[WALK_SEGS];
      int  rise[WALK_SEGS];
      env.walk_sum_range(b, low, high);
      base = int'($floor(low + (high - low) / 8.0));
      for (int k = 1; k <= WALK_SEGS; k++) begin
        node[k] = int'($floor(env.scanner.walk_fraction(b, real'(base + (k << WALK_STEEP_SHIFT))) + 0.5));
      end
      node[0] = node[1] - WALK_STEEP_RISE * (1 << WALK_STEEP_SHIFT);
      for (int k = 0; k < WALK_SEGS; k++) begin
        start[k] = node[k];
        rise[k]  = node[k+1] - node[k];
      end
      env.load_walk_block(b, base, WALK_STEEP_SHIFT, start, rise);
      $display("walk block %0d: WALK_BASE %0d, WALK_SHIFT %0d, lowest segment D %0d (steep curve)", b, base,
               WALK_STEEP_SHIFT, rise[0]);
    endtask

    // WALK_SHIFT 0 at the middle of the block's S range, every segment falling by
    // WALK_EXACT_RISE, lifted so that the curve stays near the rendered walk
    task load_exact_curve(int b);
      real low;
      real high;
      int  base;
      int  top;
      int  start[WALK_SEGS];
      int  rise[WALK_SEGS];
      env.walk_sum_range(b, low, high);
      base = int'($floor((low + high) / 2.0));
      top  = int'($floor(env.scanner.walk_fraction(b, real'(base + WALK_SEGS / 2)) + 0.5)) + WALK_EXACT_LIFT;
      for (int k = 0; k < WALK_SEGS; k++) begin
        start[k] = top + k * WALK_EXACT_RISE;
        rise[k]  = WALK_EXACT_RISE;
      end
      env.load_walk_block(b, base, 0, start, rise);
      $display("walk block %0d: WALK_BASE %0d, WALK_SHIFT 0, W[0] %0d, D %0d (exact lanes)", b, base, top,
               WALK_EXACT_RISE);
    endtask

    // photons around every inner edge of every block, each aimed by its noise-free S
    task walk_edge_photons();
      longint unsigned t_fx;
      real             target;
      real             kev;
      int              crystal;
      repeat (WALK_LEAD) @(posedge vif.clk);
      for (int k = 1; k < WALK_SEGS; k++) begin
        for (int shot = 0; shot < WALK_EDGE_SHOTS; shot++) begin
          for (int b = 0; b < NUM_BLOCKS; b++) begin
            repeat (WALK_EDGE_SPACING) @(posedge vif.clk);
            crystal = $urandom_range(0, 255);
            t_fx    = ((vif.now + WALK_LEAD) << FRAC_W) + longint'($urandom_range(0, 4095));
            target  = real'(env.mcfg.walk_base(b)) + real'(k) * walk_segment_width(b) +
                      (2.0 * uniform() - 1.0) * walk_edge_span(b);
            kev     = env.scanner.kev_for_sum(b, crystal, target, t_fx);
            env.scanner.add_local(b, crystal, kev, t_fx, 4);
          end
        end
      end
    endtask

    // photons in turn for the exact-lane and the steep curve
    task walk_directed_photons();
      longint unsigned t_fx;
      real             target;
      real             kev;
      int              crystal;
      int              b;
      for (int i = 0; i < 2 * WALK_DIRECTED_PHOTONS; i++) begin
        repeat (WALK_DIRECTED_SPACING) @(posedge vif.clk);
        b       = (i % 2 == 0) ? WALK_EXACT_BLOCK : WALK_STEEP_BLOCK;
        crystal = $urandom_range(0, 255);
        t_fx    = ((vif.now + WALK_LEAD) << FRAC_W) + longint'($urandom_range(0, 4095));
        target  = real'(env.mcfg.walk_base(b) + WALK_DIRECTED_CENTRE) +
                  (2.0 * uniform() - 1.0) * WALK_DIRECTED_SPAN;
        kev     = env.scanner.kev_for_sum(b, crystal, target, t_fx);
        env.scanner.add_local(b, crystal, kev, t_fx, 4);
      end
    endtask
