// =============================================================================
// brg_model_pkg.sv : transaction-level reference model of Baringo-CP
// =============================================================================

package brg_model_pkg;

  import brg_pkg::*;
  import brg_reg_pkg::*;

  localparam longint unsigned TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam longint unsigned COARSE_MASK = (64'd1 << COARSE_W) - 1;
  localparam longint unsigned HIT_TIME_MASK = (64'd1 << HIT_TIME_W) - 1;
  localparam int HISTORY = 4096;
  localparam int FINE_MAX = (1 << FINE_W) - 1;
  localparam int FINE_HALF = 1 << (FINE_EXTRA_W - 1);
  // centres the four floored lanes in the walk sum
  localparam int WALK_SUM_CENTRE = 2;
  localparam longint WALK16_MAX = (longint'(1) << (WALK16_W - 1)) - 1;
  localparam longint WALK16_MIN = -(longint'(1) << (WALK16_W - 1));

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct {
    int              block;
    longint          index;
    longint unsigned coarse;
    int              baseline[NUM_CHANNELS];
    bit              tail;
    bit              close;
    int              id;
  } m_trig_t;

  typedef struct {
    ev_status_e      status;
    int              block;
    longint unsigned coarse;
    int              lane[NUM_CHANNELS];
    int              lane_frac[NUM_CHANNELS];
    int              frac_sum;
    int              peak;
    longint unsigned ready;
    int              settle;
    string           window;
    m_trig_t         trig;
  } m_event_t;

  typedef struct {
    ev_status_e      status;
    int              block;
    longint unsigned coarse;
    int              sum;
    int              frac_sum;
    int              walk_sum;
    int              ix;
    int              iy;
    int              crystal;
    int              layer;
    bit              sum_zero;
    int              energy;
    bit              partial;
    int              epoch;
    m_event_t        event_rec;
  } m_anger_t;

  typedef struct {
    int              block;
    int              code;
    longint unsigned coarse;
    int              frac;
    longint unsigned accept_now;
  } m_hit_t;

  typedef struct {
    longint unsigned ts;
    int              crystal;
    int              energy;
    int              origin;
    bit              owned;
    bit              layer;
    int              trig_id;
    longint unsigned trig_coarse;
    bit              partial;
    bit              recovered;
    int              partner_id;
    longint unsigned arrive_lo;
    longint unsigned arrive_hi;
    int              epoch;
    int              run_index;
  } m_single_t;

  typedef struct {
    bit [1:0]        kind;
    int              crystal_a;
    int              crystal_b;
    int              tof;
    int              energy_a;
    int              energy_b;
    bit              layer_a;
    bit              layer_b;
    int              raw_energy_a;
    int              raw_energy_b;
    bit              layer_format;
    longint unsigned t_open;
    longint unsigned ts_a;
    longint unsigned ts_b;
    int              id_a;
    int              id_b;
    longint unsigned later;
    bit [63:0]       word;
  } m_pair_t;

  // modular time helpers on 56-bit values
  function automatic longint time_diff(longint unsigned a, longint unsigned b);
    longint unsigned d;
    d = (a - b) & TIME_MASK;
    if (d[TIME_W-1]) return longint'(d | ~TIME_MASK);
    return longint'(d);
  endfunction

  function automatic longint coarse_diff(longint unsigned a, longint unsigned b);
    longint unsigned d;
    d = (a - b) & COARSE_MASK;
    if (d[COARSE_W-1]) return longint'(d | ~COARSE_MASK);
    return longint'(d);
  endfunction

  function automatic int sext(int value, int width);
    int shift;
    shift = 32 - width;
    return (value <<< shift) >>> shift;
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration and table mirror
  // ---------------------------------------------------------------------------
  class brg_model_cfg;
    bit     run;
    bit     reject_both;
    bit     delayed_enable;
    int     sector_id;
    int     trig_thresh[NUM_BLOCKS];
    int     rearm_thresh[NUM_BLOCKS];
    int     baseline_hold;
    int     pileup_step;
    int     freeze_max;
    int     pileup_len;
    int     block_kernel[NUM_BLOCKS];
    int     e_low;
    int     e_high;
    int     match_offset;
    int     match_tol;
    int     hit_timeout;
    int     sort_latency;
    int     wm_interval;
    int     stale_limit;
    bit     import_enable[NUM_IMPORTS];
    bit     import_owned[NUM_IMPORTS];
    int     import_sector[NUM_IMPORTS];
    int     window;
    int     fan;
    int     delay_offset;
    int     lm_eshift;
    bit     lm_doi;
    bit     lm_format;
    int     flood_block;
    bit     flood_window_only;
    int     spec_shift;
    bit     spec_enable[SPEC_SELECTS];
    int     spec_crystal[SPEC_SELECTS];
    bit     spec_layer[SPEC_SELECTS];
    bit     cd_mode;
    int     cd_block;
    int     cd_log2;
    bit     ics_enable;
    int     ics_e_low;
    int     ics_window;
    // ICS_ADJ rows, row r in bits [8r+7:8r]
    bit [63:0] ics_adj;
    bit     lt_enable;
    int     lt_log2;
    bit     rs_enable;
    // list-mode compression registers as written, and CTRL.LM_COMPRESS
    bit     lm_compress;
    bit     lm_packed;
    int     lm_tof_shift;
    int     lm_tof_short;
    bit     lm_e_drop;
    int     lm_e_short;
    int     lm_e_base;
    int     lm_flush;
    bit     walk_enable;

    int     coef[KERNEL_SLOTS][MAX_TAPS];
    int     desc0[KERNEL_SLOTS];
    int     sumh[KERNEL_SLOTS];
    shortint unsigned posmap[TBL_POSMAP_SIZE];
    int     gain[TBL_GAIN_SIZE];
    int     skew[TBL_SKEW_SIZE];
    int     fine[TBL_FINE_SIZE];
    bit [31:0] walk_seg[NUM_BLOCKS][WALK_SEGS];
    bit [31:0] walk_desc[NUM_BLOCKS];

    function new();
      reset_registers();
    endfunction

    // register reset values; tables keep their contents
    function void reset_registers();
      run            = 0;
      reject_both    = 0;
      delayed_enable = 0;
      sector_id      = 0;
      foreach (trig_thresh[b]) begin
        trig_thresh[b]  = int'(RST_TRIG_THRESH);
        rearm_thresh[b] = int'(RST_REARM_THRESH);
        block_kernel[b] = 0;
      end
      baseline_hold = int'(RST_BASELINE_HOLD);
      pileup_step   = int'(RST_PILEUP_STEP);
      freeze_max    = int'(RST_FREEZE_MAX);
      pileup_len    = int'(RST_PILEUP_LEN);
      e_low         = 0;
      e_high        = int'(RST_E_HIGH);
      match_offset  = 0;
      match_tol     = int'(RST_MATCH_TOL);
      hit_timeout   = int'(RST_HIT_TIMEOUT);
      sort_latency  = int'(RST_SORT_LATENCY);
      wm_interval   = int'(RST_WM_INTERVAL);
      stale_limit   = int'(RST_STALE_LIMIT);
      window        = int'(RST_WINDOW);
      fan           = int'(RST_FAN);
      delay_offset  = int'(RST_DELAY_OFFSET);
      lm_eshift     = int'(RST_LM_ESHIFT);
      lm_doi        = 0;
      lm_format     = 0;
      flood_block       = 0;
      flood_window_only = 0;
      spec_shift        = 0;
      foreach (spec_enable[i]) begin
        spec_enable[i]  = 0;
        spec_crystal[i] = 0;
        spec_layer[i]   = 0;
      end
      foreach (import_enable[i]) begin
        import_enable[i] = 0;
        import_owned[i]  = 0;
        import_sector[i] = 0;
      end
      cd_mode  = 0;
      cd_block = 0;
      cd_log2  = int'(RST_CD_LOG2);
      ics_enable = 0;
      ics_e_low  = 0;
      ics_window = int'(RST_ICS_WINDOW);
      ics_adj    = '0;
      lt_enable  = 0;
      lt_log2    = int'(RST_LT_LOG2);
      rs_enable  = 0;
      lm_compress  = 0;
      lm_packed    = 0;
      lm_tof_shift = 0;
      lm_tof_short = int'(RST_LM_TOF_SHORT);
      lm_e_drop    = 0;
      lm_e_short   = int'(RST_LM_E_SHORT);
      lm_e_base    = 0;
      lm_flush     = int'(RST_LM_FLUSH);
      walk_enable  = 0;
    endfunction

    // LT_LOG2 as brg_live uses it
    function int lt_log2_used();
      if (lt_log2 < LT_LOG2_MIN) return LT_LOG2_MIN;
      if (lt_log2 > LT_LOG2_MAX) return LT_LOG2_MAX;
      return lt_log2;
    endfunction

    function bit partial_band(int energy);
      return ics_enable && energy >= ics_e_low && energy < e_low && energy <= e_high;
    endfunction

    // CD_LOG2 as the TDC uses it
    function int cd_log2_used();
      if (cd_log2 < 12) return 12;
      if (cd_log2 > 24) return 24;
      return cd_log2;
    endfunction

    // descriptor fields
    function int kernel_type(int slot);
      return (desc0[slot] >> DESC_TYPE_LSB) & 3;
    endfunction

    function int kernel_len(int slot);
      return ((desc0[slot] >> DESC_LEN_LSB) & 31) + 1;
    endfunction

    function int kernel_offset(int slot);
      return (desc0[slot] >> DESC_OFFSET_LSB) & 63;
    endfunction

    function int kernel_nout(int slot);
      return 1 << ((desc0[slot] >> DESC_NOUT_LSB) & 3);
    endfunction

    function int kernel_shift(int slot);
      return (desc0[slot] >> DESC_SHIFT_LSB) & 31;
    endfunction

    // expanded tap k of a slot
    function int tap(int slot, int k);
      int m;
      int half;
      m    = kernel_len(slot);
      half = (m + 1) / 2;
      case (kernel_type(slot))
        int'(KERNEL_SYMMETRIC): return (k < half) ? coef[slot][k] : coef[slot][m-1-k];
        int'(KERNEL_ANTISYMMETRIC): begin
          if (k < m - 1 - k) return coef[slot][k];
          if (k > m - 1 - k) return -coef[slot][m-1-k];
          return 0;
        end
        default: return coef[slot][k];
      endcase
    endfunction

    // number of stored coefficients of a slot, type 3 runs as general
    function int stored_taps(int slot);
      if (kernel_folded(slot)) return (kernel_len(slot) + 1) / 2;
      return kernel_len(slot);
    endfunction

    function bit kernel_folded(int slot);
      return kernel_type(slot) == int'(KERNEL_SYMMETRIC) ||
             kernel_type(slot) == int'(KERNEL_ANTISYMMETRIC);
    endfunction

    // sum of the expanded taps, the SUMH that software programs
    function int tap_sum(int slot);
      int total;
      total = 0;
      for (int k = 0; k < kernel_len(slot); k++) total += tap(slot, k);
      return total;
    endfunction

    // ---- table window -----------------------------------------------------------
    function void table_write(int sel, int addr, bit [31:0] data);
      case (sel)
        int'(TBL_COEF): coef[addr / MAX_TAPS][addr % MAX_TAPS] = sext(int'(data[15:0]), 16);
        int'(TBL_DESC): begin
          if (addr % 2 == 0) desc0[addr / 2] = int'(data[20:0]);
          else sumh[addr / 2] = sext(int'(data[SUMH_W-1:0]), SUMH_W);
        end
        int'(TBL_POSMAP): posmap[addr] = 16'(data[MAP_ENTRY_W-1:0]);
        int'(TBL_GAIN):   gain[addr] = int'(data[15:0]);
        int'(TBL_SKEW):   skew[addr] = int'(data[15:0]);
        int'(TBL_FINE):   fine[addr] = int'(data[FINE_W-1:0]);
        int'(TBL_WALK):   walk_write(addr, data);
        default: ;
      endcase
    endfunction

    // ---- time-walk table ----------------------------------------------------------
    function void walk_write(int addr, bit [31:0] data);
      bit [31:0] kept;
      if (addr < TBL_WALK_DESC_BASE) begin
        walk_seg[addr / WALK_SEGS][addr % WALK_SEGS] = data;
        return;
      end
      kept = '0;
      kept[WALK_BASE_LSB+:WALK_BASE_W]   = data[WALK_BASE_LSB+:WALK_BASE_W];
      kept[WALK_SHIFT_LSB+:WALK_SHIFT_W] = data[WALK_SHIFT_LSB+:WALK_SHIFT_W];
      walk_desc[addr - TBL_WALK_DESC_BASE] = kept;
    endfunction

    function bit [31:0] walk_read(int addr);
      if (addr < TBL_WALK_DESC_BASE) return walk_seg[addr / WALK_SEGS][addr % WALK_SEGS];
      return walk_desc[addr - TBL_WALK_DESC_BASE];
    endfunction

    function int walk_base(int block);
      return int'(walk_desc[block][WALK_BASE_LSB+:WALK_BASE_W]);
    endfunction

    function int walk_shift(int block);
      return int'(walk_desc[block][WALK_SHIFT_LSB+:WALK_SHIFT_W]);
    endfunction

    function int walk_start(int block, int k);
      return sext(int'(walk_seg[block][k][WALK_W_LSB+:WALK_VALUE_W]), WALK_VALUE_W);
    endfunction

    function int walk_rise(int block, int k);
      return sext(int'(walk_seg[block][k][WALK_D_LSB+:WALK_VALUE_W]), WALK_VALUE_W);
    endfunction

    // Segment and position of a walk sum S256 in 1/256 of a unit, clamped below the
    // first and past the last segment.
    function void walk_place(int block, int walk_sum, output int k, output longint f);
      longint u;
      int     width;
      u     = longint'(walk_sum) - (longint'(walk_base(block)) <<< LANE_FRAC_W);
      width = walk_shift(block) + LANE_FRAC_W;
      if (u < 0) begin
        k = 0;
        f = 0;
      end else if ((u >>> width) > WALK_SEGS - 1) begin
        k = WALK_SEGS - 1;
        f = (longint'(1) << width) - 1;
      end else begin
        k = int'(u >>> width);
        f = u & ((longint'(1) << width) - 1);
      end
    endfunction

    // WALK16 before saturation, in sixteenths of an LSB
    function longint walk_unsaturated(int block, int walk_sum);
      int     k;
      int     s;
      longint f;
      walk_place(block, walk_sum, k, f);
      s = walk_shift(block);
      return 16 * longint'(walk_start(block, k)) +
             ((longint'(walk_rise(block, k)) * f + (longint'(1) << (s + 3))) >>> (s + 4));
    endfunction

    // WALK16 of a block at walk sum S256
    function int walk_value(int block, int walk_sum);
      longint value;
      value = walk_unsaturated(block, walk_sum);
      if (value > WALK16_MAX) value = WALK16_MAX;
      if (value < WALK16_MIN) value = WALK16_MIN;
      return int'(value);
    endfunction

    // read value of a kernel table entry, extended as the table format is
    function bit [31:0] table_read(int sel, int addr);
      case (sel)
        int'(TBL_COEF): return 32'(coef[addr / MAX_TAPS][addr % MAX_TAPS]);
        int'(TBL_DESC): return (addr % 2 == 0) ? 32'(desc0[addr / 2]) : 32'(sumh[addr / 2]);
        int'(TBL_POSMAP): return 32'(posmap[addr]);
        int'(TBL_GAIN):   return 32'(gain[addr]);
        int'(TBL_SKEW):   return 32'(sext(skew[addr], 16));
        int'(TBL_FINE):   return 32'(fine[addr]);
        int'(TBL_WALK):   return walk_read(addr);
        default:          return 32'd0;
      endcase
    endfunction

    // CTRL fields; a RUN rise latches the list-mode format from LM_DOI and LM_COMPRESS
    function void take_ctrl(bit [31:0] ctrl);
      if (ctrl[CTRL_RUN] && !run) begin
        lm_format = ctrl[CTRL_LM_DOI];
        lm_packed = ctrl[CTRL_LM_COMPRESS];
      end
      run               = ctrl[CTRL_RUN];
      reject_both       = ctrl[CTRL_REJECT_BOTH];
      flood_window_only = ctrl[CTRL_FLOOD_WINDOW_ONLY];
      cd_mode           = ctrl[CTRL_CD_MODE];
      delayed_enable    = ctrl[CTRL_DELAYED_EN];
      lm_doi            = ctrl[CTRL_LM_DOI];
      ics_enable        = ctrl[CTRL_ICS_EN];
      lt_enable         = ctrl[CTRL_LT_EN];
      lm_compress       = ctrl[CTRL_LM_COMPRESS];
      rs_enable         = ctrl[CTRL_RS_EN];
    endfunction

    // layered crystal index of the GAIN and SKEW tables
    static function int layered_index(int layer, int block, int crystal);
      return layer * NUM_BLOCKS * 256 + block * 256 + crystal;
    endfunction

    // pulse engine fields of the configuration port
    function void take_pulse_cfg(cfg_t port);
      run         = port.run;
      reject_both = port.reject_both;
      pileup_len  = int'(port.pileup_len);
      foreach (block_kernel[b]) block_kernel[b] = int'(port.block_kernel[b]);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Ingest: baselines, block sums, triggers
  // ---------------------------------------------------------------------------
  class brg_ingest_model;
    brg_model_cfg cfg;
    int           baseline[NUM_LANES];
    bit           armed[NUM_BLOCKS];
    bit           step_enable[NUM_BLOCKS];
    int           prev_sum[NUM_BLOCKS];
    int           hold_count[NUM_BLOCKS];
    int           freeze_run[NUM_BLOCKS];
    bit           freeze_lifted[NUM_BLOCKS];
    int           gap[NUM_BLOCKS];
    longint       index;
    int           history[HISTORY][NUM_LANES];
    int           next_id;
    int           triggers;
    int           tail_triggers;
    m_trig_t      out_q[$];
    m_trig_t      fired[$];

    // dead amounts of the last strobe, valid when its decisions saw RUN set
    int           run_strobes[NUM_BLOCKS];
    bit           last_close[NUM_BLOCKS];
    int           dead_amount[NUM_BLOCKS];
    bit           dead_valid;
    // A strobe's decision sees RUN four clocks after its accept clock, so the strobe
    // before the first one accepted with RUN set counts in R as well.
    bit           rise_stretch[NUM_BLOCKS];

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
      reset();
    endfunction

    function void reset();
      foreach (baseline[l]) baseline[l] = 16'h8000;
      foreach (armed[b]) begin
        armed[b]         = 1;
        step_enable[b]   = 0;
        prev_sum[b]      = 0;
        hold_count[b]    = 0;
        freeze_run[b]    = 0;
        freeze_lifted[b] = 0;
        gap[b]           = 255;
        run_strobes[b]   = 0;
        last_close[b]    = 0;
        dead_amount[b]   = 0;
        rise_stretch[b]  = 0;
      end
      dead_valid    = 0;
      index         = -1;
      triggers      = 0;
      tail_triggers = 0;
      out_q.delete();
      fired.delete();
    endfunction

    // stored sample of a lane, offset binary
    function int stored(longint sample_index, int lane);
      return history[int'(sample_index % HISTORY)][lane];
    endfunction

    // Dead amount of one block and strobe: keep-first dead strobes plus the reject-both
    // look-back settled at a trigger. R counts strobes seen with RUN set.
    function int dead_strobes(int b, int g, bit fire);
      int keep;
      int look;
      int p;
      int r;
      p = cfg.pileup_len;
      if (run_strobes[b] < 255) run_strobes[b]++;
      r    = run_strobes[b] + (rise_stretch[b] ? 1 : 0);
      if (r > 255) r = 255;
      keep = (g < p) ? 1 : 0;
      look = 0;
      if (cfg.reject_both && fire) begin
        if (g < p) begin
          look = (!last_close[b] && g < r) ? 1 : 0;
        end else begin
          look = p - 1;
          if (g - p < look) look = g - p;
          if (r - 1 < look) look = r - 1;
          if (look < 0) look = 0;
        end
      end
      return keep + look;
    endfunction

    function void strobe(int raw[NUM_LANES], longint unsigned coarse, bit run);
      int sub;
      int sum;
      int rise;
      bit frozen;
      bit fire;
      bit tail;
      bit was_armed;
      bit close;
      int rearm;
      m_trig_t trig;

      index++;
      foreach (raw[l]) history[int'(index % HISTORY)][l] = raw[l] - 2048;
      dead_valid = run;
      if (!run) begin
        foreach (run_strobes[b]) run_strobes[b] = 0;
        foreach (rise_stretch[b]) rise_stretch[b] = 1;
      end

      for (int b = 0; b < NUM_BLOCKS; b++) begin
        // block sum
        sum = 0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          sub = (raw[4*b+c] << 4) - baseline[4*b+c];
          sum += sub;
        end
        sum = sum >>> 4;
        if (sum > 32767) sum = 32767;
        if (sum < -32768) sum = -32768;
        rise  = sum - prev_sum[b];
        rearm = sext(cfg.rearm_thresh[b], 16);

        // trigger rules in their order
        fire      = 0;
        tail      = 0;
        was_armed = armed[b];
        if (armed[b] && sum >= sext(cfg.trig_thresh[b], 16)) begin
          fire     = 1;
          armed[b] = 0;
        end else if (!armed[b] && step_enable[b] && rise > sext(cfg.pileup_step, 16)) begin
          fire = 1;
          tail = 1;
        end
        if (fire) step_enable[b] = 0;
        else if (rise <= sext(cfg.pileup_step, 16)) step_enable[b] = 1;
        if (!was_armed && sum < rearm) armed[b] = 1;
        if (gap[b] < 255) gap[b]++;
        dead_amount[b] = run ? dead_strobes(b, gap[b], fire) : 0;
        close = 0;
        if (fire) begin
          close         = gap[b] < cfg.pileup_len;
          last_close[b] = close;
          gap[b]        = 0;
        end

        if (fire && run) begin
          trig.block  = b;
          trig.index  = index;
          trig.coarse = coarse;
          for (int c = 0; c < NUM_CHANNELS; c++) trig.baseline[c] = baseline[4*b+c];
          trig.tail  = tail;
          trig.close = close;
          trig.id    = next_id++;
          if (tail) tail_triggers++;
          else triggers++;
          out_q.push_back(trig);
          fired.push_back(trig);
        end

        // baseline freeze
        frozen = 0;
        if (!run) begin
          hold_count[b]    = 0;
          freeze_run[b]    = 0;
          freeze_lifted[b] = 0;
        end else if (freeze_lifted[b]) begin
          if (sum < rearm) begin
            freeze_lifted[b] = 0;
            hold_count[b]    = 0;
            freeze_run[b]    = 0;
          end
        end else begin
          frozen = (sum >= rearm) || (hold_count[b] > 0);
          if (sum >= rearm) hold_count[b] = cfg.baseline_hold;
          else if (hold_count[b] > 0) hold_count[b]--;
          if (!frozen) begin
            freeze_run[b] = 0;
          end else if (freeze_run[b] + 1 > cfg.freeze_max) begin
            freeze_lifted[b] = 1;
            frozen           = 0;
          end else begin
            freeze_run[b]++;
          end
        end

        // baseline update
        if (!frozen) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            int diff;
            diff = (raw[4*b+c] << 4) - baseline[4*b+c];
            baseline[4*b+c] = (baseline[4*b+c] + (diff >>> 4)) & 16'hffff;
          end
        end
        prev_sum[b] = sum;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Pulse engine: pile-up policy, kernel, peak, baseline correction
  // ---------------------------------------------------------------------------
  // Start of an ok record, in strobes after its store write, and the clocks added to a
  // worst-case service, for the latest start the model allows
  localparam int START_SLACK        = 2;
  localparam int START_SLACK_CLOCKS = 8;

  // Clocks from the latest start of a record to its energy class, covering the result
  // pipeline, the Anger and energy steps and a stall per store write, with margin
  localparam int CLASS_MARGIN       = 64;

  // clocks from the energy class to the sorter's input, with margin
  localparam int MATCH_MARGIN       = 16;

  class brg_pulse_model;
    brg_model_cfg    cfg;
    brg_ingest_model ingest;
    m_trig_t         queue[$];
    ev_status_e      status_q[$];
    m_event_t        out_q[$];
    int              pileups;
    int              events;

    // earliest and latest store index at which the engine can next start
    longint          free_lo;
    longint          free_hi;
    longint          start_lag;
    int              stale_records;
    int              stale_open;
    int              open_ids[$];
    int              stale_ids[$];

    // store index bounds of the start of one record, measured by a test
    bit              hint_valid;
    int              hint_block;
    longint          hint_index;
    longint          hint_lo;
    longint          hint_hi;

    function new(brg_model_cfg cfg, brg_ingest_model ingest);
      this.cfg    = cfg;
      this.ingest = ingest;
    endfunction

    function void reset();
      queue.delete();
      status_q.delete();
      out_q.delete();
      pileups       = 0;
      events        = 0;
      free_lo       = -1;
      free_hi       = -1;
      stale_records = 0;
      stale_open    = 0;
      open_ids.delete();
      stale_ids.delete();
      hint_valid = 0;
    endfunction

    function void push(m_trig_t trig);
      ev_status_e status;
      status = (trig.tail || trig.close) ? EV_PILEUP : EV_OK;
      if (status == EV_PILEUP) pileups++;
      if (cfg.reject_both && trig.close) begin
        for (int i = queue.size() - 1; i >= 0; i--) begin
          if (queue[i].block == trig.block) begin
            if (status_q[i] != EV_PILEUP) begin
              status_q[i] = EV_PILEUP;
              pileups++;
            end
            break;
          end
        end
      end
      queue.push_back(trig);
      status_q.push_back(status);
    endfunction

    // last sample index a trigger waits for
    function longint ready_index(m_trig_t trig);
      int     slot;
      longint need;
      slot = cfg.block_kernel[trig.block];
      need = trig.index + cfg.kernel_offset(slot) + cfg.kernel_nout(slot) - 1;
      if (trig.index + cfg.pileup_len - 1 > need) need = trig.index + cfg.pileup_len - 1;
      return need;
    endfunction

    // MAC steps of one trigger and its worst-case service in clocks
    function int steps(int slot);
      int count;
      if (cfg.kernel_folded(slot)) count = cfg.kernel_nout(slot) * ((cfg.kernel_len(slot) + 1) / 2);
      else count = cfg.kernel_nout(slot) * cfg.kernel_len(slot);
      return (count < 5) ? 5 : count;
    endfunction

    function int service(int slot);
      return steps(slot) + (steps(slot) + 2) / 3;
    endfunction

    function longint window_first(m_trig_t trig);
      int slot;
      slot = cfg.block_kernel[trig.block];
      return trig.index + cfg.kernel_offset(slot) - cfg.kernel_len(slot) + 1;
    endfunction

    function longint window_last(m_trig_t trig);
      int slot;
      slot = cfg.block_kernel[trig.block];
      return trig.index + cfg.kernel_offset(slot) + cfg.kernel_nout(slot) - 1;
    endfunction

    // stale rule for a start with the store written through index written, the first
    // index written since reset being 0
    function bit window_lost(m_trig_t trig, longint written);
      int slot;
      slot = cfg.block_kernel[trig.block];
      if (window_first(trig) < 0) return 1;
      return written - window_first(trig) + (service(slot) + 4) / 4 + 1 >= STORE_DEPTH;
    endfunction

    // The start of a record behind others is known only between the earliest start (its
    // own readiness, or the previous start plus its MAC steps) and the latest (readiness
    // or the previous latest start plus a worst-case service, each with slack). A record
    // is stale when the rule holds at both ends and ok when it holds at neither. Between,
    // the outcome is open and counted, so that a test can refuse such stimulus.
    function ev_status_e start_status(m_trig_t trig, ev_status_e status);
      longint need;
      longint lo;
      longint hi;
      int     slot;
      start_lag = 0;
      if (status != EV_OK) begin
        if (free_hi >= 0) free_hi++;
        return status;
      end
      slot = cfg.block_kernel[trig.block];
      need = ready_index(trig);
      lo   = (free_lo > need) ? free_lo : need;
      hi   = (free_hi > need + START_SLACK) ? free_hi : need + START_SLACK;
      if (hint_valid && trig.block == hint_block && trig.index == hint_index) begin
        if (hint_lo > lo) lo = hint_lo;
        if (hint_hi < hi) hi = hint_hi;
      end
      if (window_lost(trig, lo)) begin
        stale_records++;
        stale_ids.push_back(trig.id);
        free_lo = lo;
        free_hi = hi + 1;
        return EV_STALE;
      end
      if (window_lost(trig, hi)) begin
        stale_open++;
        open_ids.push_back(trig.id);
      end
      start_lag = hi - need;
      free_lo = lo + steps(slot) / 4;
      free_hi = hi + (service(slot) + START_SLACK_CLOCKS + 3) / 4;
      return EV_OK;
    endfunction

    // clocks from ready to the latest energy class of the record that just started
    function int settle_clocks(m_trig_t trig);
      return 4 * int'(start_lag) + service(cfg.block_kernel[trig.block]) + CLASS_MARGIN;
    endfunction

    function void step(longint unsigned coarse);
      m_event_t ev;
      while (queue.size() > 0 && ingest.index >= ready_index(queue[0])) begin
        ev        = compute(queue[0], start_status(queue[0], status_q[0]));
        ev.ready  = coarse;
        ev.settle = settle_clocks(queue[0]);
        out_q.push_back(ev);
        void'(queue.pop_front());
        void'(status_q.pop_front());
      end
    endfunction

    // drain whatever is left at the end of a run
    function void flush(longint unsigned coarse);
      m_event_t ev;
      while (queue.size() > 0) begin
        ev        = compute(queue[0], start_status(queue[0], status_q[0]));
        ev.ready  = coarse;
        ev.settle = settle_clocks(queue[0]);
        out_q.push_back(ev);
        void'(queue.pop_front());
        void'(status_q.pop_front());
      end
    endfunction

    function m_event_t compute(m_trig_t trig, ev_status_e status);
      m_event_t ev;
      int slot;
      int m;
      int nout;
      int offset;
      int shift;
      longint acc[4][NUM_CHANNELS];
      longint best;
      longint total;
      longint value;
      longint corrected;

      ev.status = status;
      ev.block  = trig.block;
      ev.coarse = trig.coarse;
      ev.trig   = trig;
      ev.peak   = 0;
      foreach (ev.lane[c]) begin
        ev.lane[c]      = 0;
        ev.lane_frac[c] = 0;
      end
      ev.frac_sum = 0;
      if (status != EV_OK) return ev;

      slot   = cfg.block_kernel[trig.block];
      m      = cfg.kernel_len(slot);
      nout   = cfg.kernel_nout(slot);
      offset = cfg.kernel_offset(slot);
      shift  = cfg.kernel_shift(slot);

      // outputs and peak
      for (int j = 0; j < nout; j++) begin
        total = 0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          acc[j][c] = 0;
          for (int k = 0; k < m; k++) begin
            acc[j][c] += longint'(cfg.tap(slot, k)) *
                         longint'(ingest.stored(trig.index + offset + j - k, 4 * trig.block + c));
          end
          total += acc[j][c];
        end
        if (j == 0 || total > best) begin
          best    = total;
          ev.peak = j;
        end
      end

      // chosen window, kept for the double-precision check
      ev.window = "";
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int k = 0; k < m; k++) begin
          ev.window = {ev.window, $sformatf(" %0d", ingest.stored(
                       trig.index + offset + ev.peak - m + 1 + k, 4 * trig.block + c))};
        end
      end

      // baseline correction, with eight bits kept below each lane's floor
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        corrected = (acc[ev.peak][c] <<< 4) -
                    longint'(trig.baseline[c] - 32768) * longint'(cfg.sumh[slot]);
        value     = corrected >>> (4 + shift);
        ev.lane_frac[c] = int'(((corrected <<< LANE_FRAC_W) >>> (4 + shift)) &
                               ((longint'(1) << LANE_FRAC_W) - 1));
        if (value < 0 || value > 65535) ev.lane_frac[c] = 0;
        if (value < 0) value = 0;
        if (value > 65535) value = 65535;
        ev.lane[c]  = int'(value);
        ev.frac_sum += ev.lane_frac[c];
      end
      events++;
      return ev;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Pulse engine at its own ports: store, queue, stale rule, counters
  // ---------------------------------------------------------------------------
  class brg_pulse_unit_model extends brg_pulse_model;
    bit     any_written;
    longint first_written;
    longint last_written;
    int     queue_ovf;
    int     stale;
    bit     dropped_last[NUM_BLOCKS];

    function new(brg_model_cfg cfg, brg_ingest_model ingest);
      super.new(cfg, ingest);
      clear();
    endfunction

    // unit reset: queue, store history and counters
    function void clear();
      reset();
      any_written = 0;
      queue_ovf   = 0;
      stale       = 0;
      foreach (dropped_last[b]) dropped_last[b] = 0;
    endfunction

    // store word of one accepted strobe, samples already signed
    function void store(longint index, int sample[NUM_BLOCKS][NUM_CHANNELS]);
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          ingest.history[int'(index % HISTORY)][4*b+c] = sample[b][c];
        end
      end
      if (!any_written) first_written = index;
      any_written  = 1;
      last_written = index;
    endfunction

    // start conditions other than the four-in-flight limit
    function bit can_start(m_trig_t trig, longint written, longint decided);
      return any_written && written >= window_last(trig) &&
             decided >= trig.index + cfg.pileup_len - 1;
    endfunction

    // stale rule applied to a start with the store written through written
    function bit stale_at(m_trig_t trig, longint written);
      longint age;
      int     slot;
      slot = cfg.block_kernel[trig.block];
      if (!any_written || window_first(trig) < first_written) return 1;
      age = written - window_first(trig);
      return age + (service(slot) + 4) / 4 + 1 >= STORE_DEPTH;
    endfunction

    // a trigger record offered to the queue, dropped when it found the queue full
    // A close record marks the block's last queued record, unless a record of
    // the block was dropped after it.
    function void enter(m_trig_t trig, bit dropped);
      if (cfg.reject_both && trig.close && !dropped_last[trig.block]) begin
        for (int i = queue.size() - 1; i >= 0; i--) begin
          if (queue[i].block == trig.block) begin
            status_q[i] = EV_PILEUP;
            break;
          end
        end
      end
      dropped_last[trig.block] = dropped;
      if (dropped) begin
        queue_ovf++;
        return;
      end
      queue.push_back(trig);
      status_q.push_back((trig.tail || trig.close) ? EV_PILEUP : EV_OK);
    endfunction

    function bit head(output m_trig_t trig, output ev_status_e status);
      if (queue.size() == 0) return 0;
      trig   = queue[0];
      status = status_q[0];
      return 1;
    endfunction

    // the head record leaves, as stale when the start found its window lost
    function m_event_t leave(bit found_stale);
      m_event_t ev;
      ev = compute(queue[0], (status_q[0] == EV_OK && found_stale) ? EV_STALE : status_q[0]);
      if (ev.status == EV_PILEUP) pileups++;
      if (ev.status == EV_STALE) stale++;
      void'(queue.pop_front());
      void'(status_q.pop_front());
      return ev;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Register block: map, access rules, counters, time base, gates, irq
  // ---------------------------------------------------------------------------
  localparam int CSR_SETTLE_CLOCKS = 3;

  typedef enum {
    ACCESS_NONE,
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1C,
    ACCESS_TABLE
  } m_access_e;

  typedef struct {
    string                                name;
    int                                   addr;
    int                                   count;
    m_access_e                            access;
    bit [31:0]                            mask;
    bit [31:0]                            reset;
  }                                     m_reg_t;

  // pins of one clock, as sampled at its closing edge
  typedef struct {
    logic                                 rst_n;
    logic                                 psel;
    logic                                 penable;
    logic                                 pwrite;
    logic [15:0]                          paddr;
    logic [31:0]                          pwdata;
    logic [3:0]                           pstrb;
    logic                                 time_sync;
    logic [NUM_UNITS-1:0]                 unit_idle;
    logic [NUM_IMPORTS-1:0]               import_stale;
    logic                                 cd_done;
    logic [NUM_CNT-1:0][CNT_INC_W-1:0]    cnt_inc;
    logic                                 snap_busy;
    logic [CNT_IDX_W-1:0]                 snap_index;
    logic [NUM_UNITS-1:0]                 tbl_ack;
    logic [NUM_UNITS-1:0][TBL_DATA_W-1:0] tbl_rdata;
  } m_csr_in_t;

  // outputs expected in one clock
  typedef struct {
    bit                  pready;
    bit                  pslverr;
    bit [31:0]           prdata;
    cmd_t                cmd;
    bit [COARSE_W-1:0]   now;
    bit                  irq;
    bit [NUM_UNITS-1:0]  cg_open;
    cfg_t                cfg;
    bit                  snap_start;
    bit                  snap_held;
    bit                  snap_known;
    bit [CNT_W-1:0]      snap_value;
    bit                  tbl_req;
    int                  tbl_unit;
    bit                  tbl_we;
    bit [TBL_SEL_W-1:0]  tbl_sel;
    bit [TBL_ADDR_W-1:0] tbl_addr;
    bit [TBL_DATA_W-1:0] tbl_wdata;
  } m_csr_out_t;

  typedef enum {
    APB_IDLE,
    APB_WAIT,
    APB_RESPOND
  } m_apb_e;

  class brg_csr_model;
    m_reg_t               map[$];
    int                   addr_of[string];
    bit                   started;
    bit [31:0]            value[int];
    bit [NUM_IRQ-1:0]     irq_status;
    bit                   irq_q;
    bit [COARSE_W-1:0]    now;
    bit [COARSE_W-33:0]   now_high;
    bit                   load_q;
    bit                   sync_prev;
    cmd_t                 cmd_q;
    bit                   clear_q;
    int                   settle;
    bit [CNT_W-1:0]       counter[NUM_CNT];
    bit [CNT_W-1:0]       shadow[NUM_CNT];
    bit                   shadow_known;
    bit [CNT_W-1:0]       snap_q;
    bit                   snap_known;
    bit                   snap_armed;
    bit [COARSE_W-1:0]    snap_deadline;
    bit                   snap_start_q;
    bit                   snap_held_q;
    bit                   cd_prev;
    bit [NUM_IMPORTS-1:0] stale_prev;
    m_apb_e               apb;
    bit                   error_q;
    bit [31:0]            rdata_q;
    bit                   req_q;
    int                   req_unit;
    bit                   req_we;
    bit [TBL_SEL_W-1:0]   req_sel;
    bit [TBL_ADDR_W-1:0]  req_addr;
    bit [TBL_DATA_W-1:0]  req_wdata;

    function new();
      build_map();
      started      = 0;
      shadow_known = 0;
      snap_known   = 0;
    endfunction

    // ---- register map -----------------------------------------------------------
    function void add(string name, int addr, int count, m_access_e access, bit [31:0] mask,
                      bit [31:0] reset);
      m_reg_t r;
      r.name   = name;
      r.addr   = addr;
      r.count  = count;
      r.access = access;
      r.mask   = mask;
      r.reset  = reset;
      map.push_back(r);
      addr_of[name] = addr;
    endfunction

    function void build_map();
      add("ID",            'h0000, 1,  ACCESS_RO,    32'h0000_0000, 32'h4252_4701);
      add("CTRL",          'h0004, 1,  ACCESS_RW,    32'h0000_3FFF, 32'h0000_0000);
      add("STATUS",        'h0008, 1,  ACCESS_RO,    32'h0000_0000, 32'h0000_0000);
      add("CMD",           'h000C, 1,  ACCESS_WO,    32'h0000_007F, 32'h0000_0000);
      add("IRQ_STATUS",    'h0010, 1,  ACCESS_W1C,   32'h0000_01FF, 32'h0000_0000);
      add("IRQ_MASK",      'h0014, 1,  ACCESS_RW,    32'h0000_01FF, 32'h0000_0000);
      add("SECTOR_ID",     'h0018, 1,  ACCESS_RW,    32'h0000_000F, 32'h0000_0000);
      add("CG_CTRL",       'h001C, 1,  ACCESS_RW,    32'h0FFF_0001, 32'h0000_0001);
      add("TIME_PRESET_L", 'h0020, 1,  ACCESS_RW,    32'hFFFF_FFFF, 32'h0000_0000);
      add("TIME_PRESET_H", 'h0024, 1,  ACCESS_RW,    32'h0000_0FFF, 32'h0000_0000);
      add("TIME_NOW_L",    'h0028, 1,  ACCESS_RO,    32'h0000_0000, 32'h0000_0000);
      add("TIME_NOW_H",    'h002C, 1,  ACCESS_RO,    32'h0000_0000, 32'h0000_0000);
      add("BASELINE_HOLD", 'h0030, 1,  ACCESS_RW,    32'h0000_00FF, 32'h0000_0008);
      add("PILEUP_STEP",   'h0034, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0190);
      add("PILEUP_LEN",    'h0038, 1,  ACCESS_RW,    32'h0000_00FF, 32'h0000_0020);
      add("FREEZE_MAX",    'h003C, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0400);
      add("BLOCK_KERNEL",  'h0040, 1,  ACCESS_RW,    32'hFFFF_FFFF, 32'h0000_0000);
      add("E_LOW",         'h0044, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0000);
      add("E_HIGH",        'h0048, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_FFFF);
      add("FLOOD_BLOCK",   'h004C, 1,  ACCESS_RW,    32'h0000_0007, 32'h0000_0000);
      add("SPEC_SHIFT",    'h0050, 1,  ACCESS_RW,    32'h0000_000F, 32'h0000_0000);
      add("CD_BLOCK",      'h0054, 1,  ACCESS_RW,    32'h0000_0007, 32'h0000_0000);
      add("CD_LOG2",       'h0058, 1,  ACCESS_RW,    32'h0000_001F, 32'h0000_0010);
      add("MATCH_OFFSET",  'h005C, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0000);
      add("MATCH_TOL",     'h0060, 1,  ACCESS_RW,    32'h0000_00FF, 32'h0000_0008);
      add("HIT_TIMEOUT",   'h0064, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0800);
      add("SORT_LATENCY",  'h0068, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0400);
      add("WM_INTERVAL",   'h006C, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0100);
      add("STALE_LIMIT",   'h0070, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0400);
      add("WINDOW",        'h0074, 1,  ACCESS_RW,    32'h0000_001F, 32'h0000_0004);
      add("FAN",           'h0078, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_FFFE);
      add("DELAY_OFFSET",  'h007C, 1,  ACCESS_RW,    32'h0000_03FF, 32'h0000_0200);
      add("LM_ESHIFT",     'h0080, 1,  ACCESS_RW,    32'h0000_000F, 32'h0000_0008);
      add("TAG_INTERVAL",  'h0084, 1,  ACCESS_RW,    32'hFFFF_FFFF, 32'h0000_0000);
      add("SNAP_INTERVAL", 'h0088, 1,  ACCESS_RW,    32'hFFFF_FFFF, 32'h0000_0000);
      add("VERSION",       'h008C, 1,  ACCESS_RO,    32'h0000_0000, 32'h0000_0108);
      add("ICS_E_LOW",     'h0090, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0000);
      add("ICS_WINDOW",    'h0094, 1,  ACCESS_RW,    32'h0000_0007, 32'h0000_0001);
      add("ICS_ADJ",       'h0098, 2,  ACCESS_RW,    32'hFFFF_FFFF, 32'h0000_0000);
      add("TRIG_THRESH",   'h00A0, 8,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_00C8);
      add("REARM_THRESH",  'h00C0, 8,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0064);
      add("IMPORT_CFG",    'h00E0, 8,  ACCESS_RW,    32'h0000_00F3, 32'h0000_0000);
      add("TBL_SEL",       'h0100, 1,  ACCESS_RW,    32'h0000_000F, 32'h0000_0000);
      add("TBL_ADDR",      'h0104, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0000);
      add("TBL_DATA",      'h0108, 1,  ACCESS_TABLE, 32'hFFFF_FFFF, 32'h0000_0000);
      add("LT_LOG2",       'h010C, 1,  ACCESS_RW,    32'h0000_001F, 32'h0000_0018);
      add("LM_TOF_SHIFT",  'h0110, 1,  ACCESS_RW,    32'h0000_0007, 32'h0000_0000);
      add("LM_TOF_SHORT",  'h0114, 1,  ACCESS_RW,    32'h0000_000F, 32'h0000_000C);
      add("LM_E_DROP",     'h0118, 1,  ACCESS_RW,    32'h0000_0001, 32'h0000_0000);
      add("LM_E_SHORT",    'h011C, 1,  ACCESS_RW,    32'h0000_0007, 32'h0000_0007);
      add("LM_E_BASE",     'h0120, 1,  ACCESS_RW,    32'h0000_00FF, 32'h0000_0000);
      add("LM_FLUSH",      'h0124, 1,  ACCESS_RW,    32'h0000_FFFF, 32'h0000_0200);
      add("WALK_CTRL",     'h0128, 1,  ACCESS_RW,    32'h0000_0001, 32'h0000_0000);
      add("SPEC_SEL",      'h0180, 32, ACCESS_RW,    32'h0001_0FFF, 32'h0000_0000);
      add("COUNTER",       'h0200, 64, ACCESS_RO,    32'h0000_0000, 32'h0000_0000);
    endfunction

    // register at an address; misaligned and unlisted addresses find none
    function bit lookup(int addr, output m_reg_t r);
      if (addr % 4 != 0) return 0;
      foreach (map[i]) begin
        if (addr >= map[i].addr && addr < map[i].addr + 4 * map[i].count) begin
          r = map[i];
          return 1;
        end
      end
      return 0;
    endfunction

    function m_access_e access(int addr);
      m_reg_t r;
      if (!lookup(addr, r)) return ACCESS_NONE;
      return r.access;
    endfunction

    function bit [31:0] field_mask(int addr);
      m_reg_t r;
      if (!lookup(addr, r)) return '0;
      return r.mask;
    endfunction

    function bit [31:0] reset_value(int addr);
      m_reg_t r;
      if (!lookup(addr, r)) return '0;
      return r.reset;
    endfunction

    function int address_of(string name, int index = 0);
      return addr_of[name] + 4 * index;
    endfunction

    function void rw_addresses(ref logic [15:0] list[$]);
      list.delete();
      foreach (map[i]) begin
        if (map[i].access == ACCESS_RW) begin
          for (int k = 0; k < map[i].count; k++) list.push_back(16'(map[i].addr + 4 * k));
        end
      end
    endfunction

    // ---- table list ---------------------------------------------------------------
    function int table_owner(int sel);
      case (sel)
        0, 1:    return U_PULSE;
        2:       return U_ANGER;
        3, 6, 7: return U_ENERGY;
        4, 10:   return U_MATCH;
        5, 8:    return U_TDC;
        9:       return U_INGEST;
        default: return -1;
      endcase
    endfunction

    function int table_size(int sel);
      case (sel)
        0:       return 512;
        1:       return 32;
        2:       return 32768;
        3, 4:    return 4096;
        5:       return 1024;
        6, 7:    return 4096;
        8:       return 128;
        9:       return 32;
        10:      return TBL_WALK_SIZE;
        default: return 0;
      endcase
    endfunction

    // ---- state --------------------------------------------------------------------
    function void reset();
      value.delete();
      foreach (map[i]) begin
        if (map[i].access == ACCESS_RW) begin
          for (int k = 0; k < map[i].count; k++) value[map[i].addr + 4 * k] = map[i].reset;
        end
      end
      irq_status = '0;
      irq_q      = 0;
      now        = '0;
      now_high   = '0;
      load_q     = 0;
      cmd_q      = '0;
      clear_q    = 0;
      settle     = 0;
      snap_armed   = 0;
      snap_start_q = 0;
      snap_held_q  = 0;
      foreach (counter[i]) counter[i] = '0;
      cd_prev    = 0;
      stale_prev = '0;
      apb        = APB_IDLE;
      error_q    = 0;
      rdata_q    = '0;
      req_q      = 0;
      started    = 1;
    endfunction

    function bit [31:0] reg_value(string name, int index = 0);
      return value[address_of(name, index)];
    endfunction

    // A snapshot counts as work from the clock of its request on.
    function bit idle(logic [NUM_UNITS-1:0] unit_idle, bit snap_work);
      return !reg_value("CTRL")[0] && (&unit_idle) && settle == 0 && !snap_work;
    endfunction

    function bit [COARSE_W-1:0] preset();
      return {reg_value("TIME_PRESET_H")[COARSE_W-33:0], reg_value("TIME_PRESET_L")};
    endfunction

    function bit [NUM_UNITS-1:0] cg_open();
      bit [31:0] cg;
      cg = reg_value("CG_CTRL");
      return {NUM_UNITS{!cg[0]}} | cg[16+:NUM_UNITS];
    endfunction

    // configuration port
    function cfg_t port_cfg();
      cfg_t      c;
      bit [31:0] ctrl;
      bit [31:0] entry;
      ctrl                = reg_value("CTRL");
      c.run               = ctrl[0];
      c.reject_both       = ctrl[1];
      c.flood_window_only = ctrl[2];
      c.cd_mode           = ctrl[3];
      c.delayed_enable    = ctrl[4];
      c.tag_enable        = ctrl[5];
      c.snap_periodic     = ctrl[6];
      c.gate_rise         = ctrl[7];
      c.gate_fall         = ctrl[8];
      c.lm_doi            = ctrl[9];
      c.ics_enable        = ctrl[10];
      c.lt_enable         = ctrl[11];
      c.lm_compress       = ctrl[12];
      c.rs_enable         = ctrl[13];
      c.sector_id         = reg_value("SECTOR_ID")[3:0];
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        c.trig_thresh[b]  = reg_value("TRIG_THRESH", b)[15:0];
        c.rearm_thresh[b] = reg_value("REARM_THRESH", b)[15:0];
        c.block_kernel[b] = reg_value("BLOCK_KERNEL")[4*b+:4];
      end
      c.baseline_hold = reg_value("BASELINE_HOLD")[7:0];
      c.pileup_step   = reg_value("PILEUP_STEP")[15:0];
      c.freeze_max    = reg_value("FREEZE_MAX")[15:0];
      c.pileup_len    = reg_value("PILEUP_LEN")[7:0];
      c.e_low         = reg_value("E_LOW")[15:0];
      c.e_high        = reg_value("E_HIGH")[15:0];
      c.ics_e_low     = reg_value("ICS_E_LOW")[15:0];
      c.flood_block   = reg_value("FLOOD_BLOCK")[2:0];
      c.spec_shift    = reg_value("SPEC_SHIFT")[3:0];
      for (int i = 0; i < SPEC_SELECTS; i++) begin
        entry                 = reg_value("SPEC_SEL", i);
        c.spec_sel[i].enable  = entry[16];
        c.spec_sel[i].layer   = entry[11];
        c.spec_sel[i].crystal = entry[10:0];
      end
      c.cd_block     = reg_value("CD_BLOCK")[2:0];
      c.cd_log2      = reg_value("CD_LOG2")[4:0];
      c.match_offset = reg_value("MATCH_OFFSET")[15:0];
      c.match_tol    = reg_value("MATCH_TOL")[7:0];
      c.hit_timeout  = reg_value("HIT_TIMEOUT")[15:0];
      c.sort_latency = reg_value("SORT_LATENCY")[15:0];
      c.wm_interval  = reg_value("WM_INTERVAL")[15:0];
      c.stale_limit  = reg_value("STALE_LIMIT")[15:0];
      c.ics_window   = reg_value("ICS_WINDOW")[ICS_WINDOW_W-1:0];
      c.ics_adj      = {reg_value("ICS_ADJ", 1), reg_value("ICS_ADJ", 0)};
      for (int i = 0; i < NUM_IMPORTS; i++) begin
        entry               = reg_value("IMPORT_CFG", i);
        c.imports[i].enable = entry[0];
        c.imports[i].owned  = entry[1];
        c.imports[i].sector = entry[7:4];
      end
      c.window        = reg_value("WINDOW")[4:0];
      c.fan           = reg_value("FAN")[15:0];
      c.delay_offset  = reg_value("DELAY_OFFSET")[9:0];
      c.lm_eshift     = reg_value("LM_ESHIFT")[3:0];
      c.tag_interval  = reg_value("TAG_INTERVAL");
      c.snap_interval = reg_value("SNAP_INTERVAL");
      c.lt_log2       = reg_value("LT_LOG2")[LT_LOG2_W-1:0];
      c.lm_tof_shift  = reg_value("LM_TOF_SHIFT")[2:0];
      c.lm_tof_short  = reg_value("LM_TOF_SHORT")[3:0];
      c.lm_e_drop     = reg_value("LM_E_DROP")[0];
      c.lm_e_short    = reg_value("LM_E_SHORT")[2:0];
      c.lm_e_base     = reg_value("LM_E_BASE")[7:0];
      c.lm_flush      = reg_value("LM_FLUSH")[15:0];
      c.walk_enable   = reg_value("WALK_CTRL")[WALK_CTRL_EN];
      return c;
    endfunction

    // ---- one access -----------------------------------------------------------------
    // error, read value and table go-ahead of a transfer in its setup clock
    function void decode(m_csr_in_t in, bit idle_now, output bit error, output bit go,
                         output bit [31:0] data);
      m_reg_t r;
      int     sel;
      int     addr;
      addr  = int'(in.paddr);
      error = 0;
      go    = 0;
      data  = '0;
      if (!lookup(addr, r)) begin
        error = 1;
        return;
      end
      case (r.access)
        ACCESS_RW: begin
          data  = value[addr];
          // SECTOR_ID and WALK_CTRL are written only while idle (6.4)
          error = in.pwrite && (r.name == "SECTOR_ID" || r.name == "WALK_CTRL") && !idle_now;
        end
        ACCESS_WO:  data = '0;
        ACCESS_W1C: data = 32'(irq_status);
        ACCESS_RO: begin
          error = in.pwrite;
          case (r.name)
            "ID":         data = r.reset;
            "VERSION":    data = r.reset;
            "TIME_NOW_L": data = now[31:0];
            "TIME_NOW_H": data = 32'(now_high);
            "COUNTER":    data = counter[(addr-r.addr)/4];
            "STATUS": begin
              data[0]     = idle_now;
              data[1]     = in.cd_done;
              data[15:8]  = in.import_stale;
              data[16+:NUM_UNITS] = in.unit_idle;
            end
            default: ;
          endcase
        end
        ACCESS_TABLE: begin
          sel   = int'(reg_value("TBL_SEL"));
          error = !idle_now || table_owner(sel) < 0 ||
                  int'(reg_value("TBL_ADDR")) >= table_size(sel) || (in.pwrite && in.pstrb != 4'hF);
          go    = !error;
        end
        default: error = 1;
      endcase
      if (error) data = '0;
    endfunction

    function bit [31:0] byte_mask(logic [3:0] strb);
      bit [31:0] mask;
      for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i] === 1'b1}};
      return mask;
    endfunction

    // ---- outputs of the present clock -------------------------------------------------
    function void outputs(bit in_reset, output m_csr_out_t e);
      e            = '{default: '0};
      e.cg_open    = in_reset ? '1 : cg_open();
      if (in_reset) return;
      e.pready     = apb == APB_RESPOND;
      e.pslverr    = apb == APB_RESPOND && error_q;
      e.prdata     = rdata_q;
      e.cmd        = cmd_q;
      e.now        = now;
      e.irq        = irq_q;
      e.cfg        = port_cfg();
      e.snap_start = snap_start_q;
      e.snap_held  = snap_held_q;
      e.snap_known = snap_known;
      e.snap_value = snap_q;
      e.tbl_req    = req_q;
      e.tbl_unit   = req_unit;
      e.tbl_we     = req_we;
      e.tbl_sel    = req_sel;
      e.tbl_addr   = req_addr;
      e.tbl_wdata  = req_wdata;
    endfunction

    // ---- end of one clock -------------------------------------------------------------
    function void clock(m_csr_in_t in);
      bit               idle_now;
      bit               complete;
      bit               write_done;
      bit [6:0]         command;
      bit [NUM_IRQ-1:0] set;
      bit [NUM_IRQ-1:0] clear;
      bit               sync_rise;
      bit               pass;
      bit               error;
      bit               go;
      bit [31:0]        data;
      m_reg_t           r;
      int               addr;
      bit               periodic;
      bit [31:0]        interval;
      bit               arm;
      bit               due;
      bit               request;
      bit               shadow_busy;
      bit               latch;

      if (in.rst_n !== 1'b1) begin
        reset();
        sync_prev = in.time_sync;
        if (shadow_known) snap_q = shadow[in.snap_index];
        snap_known = shadow_known;
        return;
      end
      if (!started) return;

      // Snapshot requests of this clock: the command pulse and the periodic
      // deadline latch at once unless the words of the last snapshot are
      // still being read, and are held until then.
      periodic    = reg_value("CTRL")[CTRL_SNAP_PERIODIC];
      interval    = reg_value("SNAP_INTERVAL");
      arm         = periodic && interval != 0 && !snap_armed;
      due         = snap_armed && !coarse_lt(now, snap_deadline);
      request     = cmd_q.snapshot || due;
      shadow_busy = snap_start_q || in.snap_busy;
      latch       = (request || snap_held_q) && !shadow_busy;

      idle_now   = idle(in.unit_idle, request || snap_held_q || shadow_busy);
      complete   = apb == APB_RESPOND && in.psel && in.penable;
      write_done = complete && in.pwrite && !error_q;
      addr       = int'(in.paddr);
      command    = '0;
      clear      = '0;
      if (write_done && access(addr) == ACCESS_WO) command = 7'(in.pwdata & byte_mask(in.pstrb));
      if (write_done && access(addr) == ACCESS_W1C) begin
        clear = NUM_IRQ'(in.pwdata & byte_mask(in.pstrb));
      end
      sync_rise = in.time_sync && !sync_prev;
      pass      = command[CMD_FLOOD_CLEAR] || command[CMD_SPEC_CLEAR] || command[CMD_CD_BUILD] ||
                  command[CMD_CD_CLEAR];

      // interrupt events
      set                   = '0;
      set[IRQ_TIME_IGNORED] = (sync_rise || command[CMD_TIME_LOAD]) && !idle_now;
      set[IRQ_CMD_IGNORED]  = pass && !idle_now;
      set[IRQ_CD_DONE]      = in.cd_done && !cd_prev;
      set[IRQ_IMPORT_STALE] = |(in.import_stale & ~stale_prev);
      set[IRQ_LM_DROP]      = in.cnt_inc[CNT_LM_DROP_PROMPT] != 0 ||
                              in.cnt_inc[CNT_LM_DROP_DELAYED] != 0 ||
                              in.cnt_inc[CNT_LM_DROP_TAG] != 0 ||
                              in.cnt_inc[CNT_LM_DROP_SNAPSHOT] != 0 ||
                              in.cnt_inc[CNT_LM_DROP_LIVE] != 0;
      set[IRQ_QUEUE_OVF]    = in.cnt_inc[CNT_QUEUE_OVF] != 0;
      set[IRQ_SORT_LATE]    = in.cnt_inc[CNT_SORT_LATE] != 0;
      set[IRQ_IMPORT_ORDER] = in.cnt_inc[CNT_IMPORT_ORDER] != 0;
      set[IRQ_STROBE_ERR]   = in.cnt_inc[CNT_STROBE_ERR] != 0;

      // transfer phases
      req_q = 0;
      case (apb)
        APB_IDLE: begin
          if (in.psel) begin
            decode(in, idle_now, error, go, data);
            error_q = error;
            if (!in.pwrite) rdata_q = data;
            if (!in.pwrite && addr == address_of("TIME_NOW_L")) now_high = now[COARSE_W-1:32];
            if (go) begin
              req_q     = 1;
              req_unit  = table_owner(int'(reg_value("TBL_SEL")));
              req_we    = in.pwrite;
              req_sel   = TBL_SEL_W'(reg_value("TBL_SEL"));
              req_addr  = TBL_ADDR_W'(reg_value("TBL_ADDR"));
              req_wdata = in.pwdata;
              apb       = APB_WAIT;
            end else begin
              apb = APB_RESPOND;
            end
          end
        end
        APB_WAIT: begin
          if (in.tbl_ack[req_unit]) begin
            if (!req_we) rdata_q = in.tbl_rdata[req_unit];
            apb = APB_RESPOND;
          end
        end
        default: apb = APB_IDLE;
      endcase

      // snapshot deadline and requests
      if (arm) snap_deadline = now + COARSE_W'(interval);
      else if (due) snap_deadline = snap_deadline + COARSE_W'(interval);
      if (cmd_q.time_load || !periodic || interval == 0) snap_armed = 0;
      else if (arm) snap_armed = 1;
      snap_held_q  = (request || snap_held_q) && shadow_busy;
      snap_start_q = latch;

      // time base and commands
      now               = load_q ? preset() : now + 1'b1;
      load_q            = (sync_rise || command[CMD_TIME_LOAD]) && idle_now;
      sync_prev         = in.time_sync;
      cmd_q.time_load   = load_q;
      cmd_q.snapshot    = command[CMD_SNAPSHOT];
      cmd_q.flood_clear = command[CMD_FLOOD_CLEAR] && idle_now;
      cmd_q.spec_clear  = command[CMD_SPEC_CLEAR] && idle_now;
      cmd_q.cd_build    = command[CMD_CD_BUILD] && idle_now;
      cmd_q.cd_clear    = command[CMD_CD_CLEAR] && idle_now;
      if (pass && idle_now) settle = CSR_SETTLE_CLOCKS;
      else if (settle > 0) settle--;

      // snapshot shadow, counters
      if (shadow_known) snap_q = shadow[in.snap_index];
      snap_known = shadow_known;
      if (latch) begin
        shadow       = counter;
        shadow_known = 1;
      end
      // Every index counts what its port adds. Indices without a named counter read
      // as zero in the block because no unit drives them.
      for (int i = 0; i < NUM_CNT; i++) begin
        counter[i] = (clear_q ? '0 : counter[i]) + CNT_W'(in.cnt_inc[i]);
      end
      clear_q = command[CMD_CNT_CLEAR];

      // interrupts
      irq_q      = |(irq_status & reg_value("IRQ_MASK")[NUM_IRQ-1:0]);
      irq_status = (irq_status & ~clear) | set;
      cd_prev    = in.cd_done;
      stale_prev = in.import_stale;

      // register file at the end of the access clock
      if (complete && !error_q && access(addr) == ACCESS_TABLE) begin
        value[address_of("TBL_ADDR")] = (reg_value("TBL_ADDR") + 1) & 32'h0000_FFFF;
      end else if (write_done && access(addr) == ACCESS_RW) begin
        void'(lookup(addr, r));
        value[addr] = ((value[addr] & ~byte_mask(in.pstrb)) | (in.pwdata & byte_mask(in.pstrb))) &
                      r.mask;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Anger arithmetic, crystal lookup, gain and window
  // ---------------------------------------------------------------------------
  class brg_anger_model;
    brg_model_cfg cfg;
    int           seed[256];
    int           sum_zero;
    int           energy_reject;

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
      foreach (seed[i]) seed[i] = int'($floor(16777216.0 / (256.0 + i + 0.5) + 0.5));
    endfunction

    function void reset();
      sum_zero      = 0;
      energy_reject = 0;
    endfunction

    // one map bin from a signed numerator
    function int map_bin(longint numerator, longint r1, int lz);
      longint q;
      q = (numerator * r1) >>> (28 - lz);
      q += 32;
      if (q < 0) q = 0;
      if (q > 63) q = 63;
      return int'(q);
    endfunction

    function m_anger_t compute(m_event_t ev);
      m_anger_t an;
      longint s;
      longint nx;
      longint ny;
      int lz;
      longint mant;
      longint r0;
      longint p;
      longint e;
      longint r1;
      longint energy;

      an.status    = ev.status;
      an.block     = ev.block;
      an.coarse    = ev.coarse;
      an.event_rec = ev;
      an.sum       = 0;
      an.frac_sum  = 0;
      an.walk_sum  = 0;
      an.ix        = 0;
      an.iy        = 0;
      an.crystal   = 0;
      an.layer     = 0;
      an.sum_zero  = 0;
      an.energy    = 0;
      an.partial   = 0;
      if (ev.status != EV_OK) return an;

      // ratios
      s  = ev.lane[0] + ev.lane[1] + ev.lane[2] + ev.lane[3];
      nx = longint'(ev.lane[1] + ev.lane[3]) - longint'(ev.lane[0] + ev.lane[2]);
      ny = longint'(ev.lane[0] + ev.lane[1]) - longint'(ev.lane[2] + ev.lane[3]);
      an.sum      = int'(s);
      an.frac_sum = ev.frac_sum;
      an.walk_sum = (int'(s) << LANE_FRAC_W) + ev.frac_sum + WALK_SUM_CENTRE;
      if (s == 0) begin
        an.ix       = 32;
        an.iy       = 32;
        an.sum_zero = 1;
        sum_zero++;
      end else begin
        lz = 0;
        while (((s << lz) & (1 << (ANGER_SUM_W - 1))) == 0) lz++;
        mant = (s << lz) & ((1 << ANGER_SUM_W) - 1);
        r0   = seed[int'((mant >> 9) & 255)];
        p    = ((mant * r0) >> 17) & ((1 << 17) - 1);
        e    = (1 << 17) - p;
        r1   = (r0 * e) >> 16;
        if (r1 > 65535) r1 = 65535;
        an.ix = map_bin(nx, r1, lz);
        an.iy = map_bin(ny, r1, lz);
      end
      an.crystal = cfg.posmap[ev.block * 4096 + an.iy * 64 + an.ix] & 255;
      an.layer   = (cfg.posmap[ev.block * 4096 + an.iy * 64 + an.ix] >> XTAL_W) & 1;

      // gain and window
      energy = (s * longint'(cfg.gain[cfg.layered_index(an.layer, ev.block, an.crystal)])) >>
               GAIN_FRAC_W;
      if (energy > 65535) energy = 65535;
      an.energy = int'(energy);
      if (cfg.partial_band(an.energy)) begin
        an.partial = 1;
      end else if (energy < cfg.e_low || energy > cfg.e_high) begin
        an.status = EV_ENERGY;
        energy_reject++;
      end
      return an;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // TDC: coarse extension and fine table
  // ---------------------------------------------------------------------------
  class brg_tdc_model;
    brg_model_cfg cfg;
    int           hits;
    int           discards;
    int           cd_bins[CD_BINS];
    longint       cd_total;
    bit           cd_done;

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
    endfunction

    function void reset();
      hits     = 0;
      discards = 0;
      cd_clear();
    endfunction

    function void cd_clear();
      foreach (cd_bins[c]) cd_bins[c] = 0;
      cd_total = 0;
      cd_done  = 0;
    endfunction

    // code-density count of an accepted word
    function void cd_count(bit [31:0] word);
      int code;
      if (!cfg.cd_mode || cd_done || int'(word[31:29]) != cfg.cd_block) return;
      code = int'(word[28:22]);
      if (cd_bins[code] < (1 << CD_COUNT_W) - 1) cd_bins[code]++;
      cd_total++;
      if (cd_total >= (longint'(1) << cfg.cd_log2_used())) cd_done = 1;
    endfunction

    // FINE entries that CD_BUILD writes for CD_BLOCK: each bin's centre in 1/65536 of
    // a period, rounded half up
    function void cd_build(output int fine[CD_BINS]);
      longint below;
      longint twice;
      longint value;
      int     log2;
      log2  = cfg.cd_log2_used();
      below = 0;
      for (int c = 0; c < CD_BINS; c++) begin
        twice = 2 * below + longint'(cd_bins[c]);
        if (log2 <= 15) value = twice << (15 - log2);
        else value = (twice + (longint'(1) << (log2 - 16))) >> (log2 - 15);
        fine[c] = (value > FINE_MAX) ? FINE_MAX : int'(value);
        below += longint'(cd_bins[c]);
      end
    endfunction

    function m_hit_t extend(bit [31:0] word, longint unsigned now);
      m_hit_t h;
      longint unsigned hc;
      h.block      = int'(word[31:29]);
      h.code       = int'(word[28:22]);
      hc           = longint'(word[21:0]);
      h.coarse     = ((now >> 22) << 22) | hc;
      if (hc > (now & 64'h3f_ffff)) h.coarse = h.coarse - (64'd1 << 22);
      h.coarse     = h.coarse & COARSE_MASK;
      h.frac       = cfg.fine[h.block * 128 + h.code];
      h.accept_now = now;
      return h;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Match: per-block hit FIFOs, orphans, skew
  // ---------------------------------------------------------------------------
  class brg_match_model;
    brg_model_cfg cfg;
    m_hit_t       fifo[NUM_BLOCKS][$];
    m_hit_t       last_hit;
    int           tdc_orphan;
    int           adc_orphan;
    int           singles;
    int           partials;
    int           last_walk;
    int           walked;

    // singles by case of the correction, for the test reports
    int           walk_cases[string];
    int           walk_blocks[$];
    int           walk_sums[$];

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
    endfunction

    function void reset();
      last_walk = 0;
      walked    = 0;
      walk_cases.delete();
      walk_blocks.delete();
      walk_sums.delete();
      foreach (fifo[b]) fifo[b].delete();
      tdc_orphan = 0;
      adc_orphan = 0;
      singles    = 0;
      partials   = 0;
    endfunction

    // hits are pushed in arrival order; a full FIFO loses its oldest
    function void push_hit(m_hit_t h);
      if (fifo[h.block].size() == 8) begin
        void'(fifo[h.block].pop_front());
        tdc_orphan++;
      end
      fifo[h.block].push_back(h);
    endfunction

    function longint residual(m_anger_t an, m_hit_t h);
      return coarse_diff(an.coarse, h.coarse) - cfg.match_offset;
    endfunction

    // returns 1 with a single when an ok event finds its hit
    function bit join_event(m_anger_t an, output m_single_t single);
      int b;
      int found;
      longint r;
      longint correction;
      longint unsigned wide;
      b = an.block;

      // hits past their timeout
      while (fifo[b].size() > 0 &&
             coarse_diff(an.event_rec.ready, fifo[b][0].coarse) > cfg.hit_timeout) begin
        void'(fifo[b].pop_front());
        tdc_orphan++;
      end

      // retire hits that are too old
      while (fifo[b].size() > 0 && residual(an, fifo[b][0]) > cfg.match_tol) begin
        void'(fifo[b].pop_front());
        tdc_orphan++;
      end

      // Only the front hit is a candidate. A block whose TDC words came out of
      // time order can hold its own hit behind a newer one, which then stays.
      found = -1;
      if (fifo[b].size() > 0) begin
        r = residual(an, fifo[b][0]);
        if (r <= cfg.match_tol && r >= -cfg.match_tol) found = 0;
      end

      if (found < 0) begin
        if (an.status == EV_OK) adc_orphan++;
        return 0;
      end

      // one rounding, half up, of the time in sixteenths of an LSB
      last_walk  = (cfg.walk_enable && an.status == EV_OK) ? cfg.walk_value(b, an.walk_sum) : 0;
      correction = 16 * longint'(sext(cfg.skew[cfg.layered_index(an.layer, b, an.crystal)], 16)) +
                   longint'(last_walk);
      wide       = ((fifo[b][found].coarse << FINE_W) + longint'(fifo[b][found].frac) -
                    correction + longint'(FINE_HALF)) & HIT_TIME_MASK;
      single.ts  = (wide >> FINE_EXTRA_W) & TIME_MASK;
      single.crystal = (cfg.sector_id << 11) | (b << 8) | an.crystal;
      single.layer   = an.layer[0];
      single.energy  = an.energy;
      single.origin  = 0;
      single.owned   = 0;
      single.trig_id = an.event_rec.trig.id;
      single.trig_coarse = an.coarse;
      single.partial     = an.partial;
      single.recovered   = 0;
      single.partner_id  = -1;
      single.epoch       = an.epoch;
      single.arrive_lo   = an.event_rec.ready;
      single.arrive_hi   = (an.event_rec.ready + longint'(an.event_rec.settle) + MATCH_MARGIN) &
                           COARSE_MASK;
      last_hit = fifo[b][found];
      fifo[b].delete(found);
      if (an.status != EV_OK) return 0;
      singles++;
      if (an.partial) partials++;
      count_walk_case(an);
      return 1;
    endfunction

    function void walk_case(string name);
      if (!walk_cases.exists(name)) walk_cases[name] = 0;
      walk_cases[name]++;
    endfunction

    function void count_walk_case(m_anger_t an);
      int     k;
      int     width;
      longint f;
      longint u;
      if (!cfg.walk_enable) begin
        walk_case("off");
        return;
      end
      walked++;
      walk_blocks.push_back(an.block);
      walk_sums.push_back(an.walk_sum);
      cfg.walk_place(an.block, an.walk_sum, k, f);
      width = cfg.walk_shift(an.block) + LANE_FRAC_W;
      u     = longint'(an.walk_sum) - (longint'(cfg.walk_base(an.block)) <<< LANE_FRAC_W);
      if (u < 0) walk_case("below");
      else if ((u >>> width) > WALK_SEGS - 1) walk_case("past");
      if (f == 0) walk_case("f_zero");
      if (f == (longint'(1) << width) - 1) walk_case("f_max");
      if (cfg.walk_rise(an.block, k) < 0) walk_case("negative_d");
      if (cfg.walk_shift(an.block) == 0) walk_case("shift0");
      if (cfg.walk_shift(an.block) == 15) walk_case("shift15");
      if (an.partial) walk_case("partial");
      if (cfg.walk_unsaturated(an.block, an.walk_sum) !=
          longint'(cfg.walk_value(an.block, an.walk_sum))) begin
        walk_case("saturated");
      end
    endfunction

    // hits still waiting at the end time out
    function void flush();
      foreach (fifo[b]) begin
        tdc_orphan += fifo[b].size();
        fifo[b].delete();
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Coincidence comparator: window, earliest-winner, ownership, counters
  // ---------------------------------------------------------------------------
  class brg_coinc_model;
    brg_model_cfg cfg;
    bit           delayed;
    int           count[COINC_NUM_CNT];
    m_pair_t      pairs[$];
    m_pair_t      elsewhere[$];
    m_single_t    group[$];
    int           winner;
    int           partner;
    longint unsigned t_open;

    function new(brg_model_cfg cfg, bit delayed);
      this.cfg     = cfg;
      this.delayed = delayed;
    endfunction

    function void reset();
      foreach (count[i]) count[i] = 0;
      pairs.delete();
      elsewhere.delete();
      group.delete();
    endfunction

    function bit valid_pair(m_single_t a, m_single_t b);
      m_single_t remote;
      int other;
      if ((a.origin == 0) == (b.origin == 0)) return 0;
      remote = (a.origin == 0) ? b : a;
      other  = (remote.crystal >> 11) & 15;
      return cfg.fan[(other - cfg.sector_id) & 15];
    endfunction

    function void count_member(m_single_t s, int local_index, int import_index);
      if (s.origin == 0) count[local_index]++;
      else count[import_index]++;
    endfunction

    function void close_group();
      m_single_t a;
      m_single_t b;
      m_single_t remote;
      m_pair_t pair;
      longint diff;
      if (group.size() == 0) return;
      if (winner >= 0) begin
        remote = (group[winner].origin == 0) ? group[partner] : group[winner];
        if (group[winner].crystal < group[partner].crystal ||
            (group[winner].crystal == group[partner].crystal && group[winner].origin == 0)) begin
          a = group[winner];
          b = group[partner];
        end else begin
          a = group[partner];
          b = group[winner];
        end
        diff           = time_diff(a.ts, b.ts);
        pair.kind      = delayed ? LM_DELAYED : LM_PROMPT;
        pair.crystal_a = a.crystal;
        pair.crystal_b = b.crystal;
        pair.tof       = int'(diff >>> 1);
        pair.layer_a   = a.layer;
        pair.layer_b   = b.layer;
        pair.raw_energy_a = a.energy;
        pair.raw_energy_b = b.energy;
        pair.t_open    = t_open;
        pair.ts_a      = a.ts;
        pair.ts_b      = b.ts;
        pair.id_a      = a.trig_id;
        pair.id_b      = b.trig_id;
        pair.later     = (a.origin == 0) ? a.trig_coarse : (a.ts >> FRAC_W);
        if (b.origin == 0 && coarse_diff(b.trig_coarse, pair.later) > 0) pair.later = b.trig_coarse;
        if (b.origin != 0 && coarse_diff(b.ts >> FRAC_W, pair.later) > 0) pair.later = b.ts >> FRAC_W;
        format_word(pair, cfg.lm_format, cfg.lm_eshift);
        if (remote.owned) begin
          pairs.push_back(pair);
          count[COINC_CNT_PAIRS]++;
        end else begin
          elsewhere.push_back(pair);
          count[COINC_CNT_ELSEWHERE]++;
        end
        foreach (group[i]) begin
          if (i != winner && i != partner) begin
            count_member(group[i], COINC_CNT_MULT_LOCAL, COINC_CNT_MULT_IMPORT);
          end
        end
      end else begin
        foreach (group[i]) count_member(group[i], COINC_CNT_UNP_LOCAL, COINC_CNT_UNP_IMPORT);
      end
      group.delete();
    endfunction

    // list-mode word of a pair in one format, with its energy fields
    static function void format_word(ref m_pair_t pair, input bit layer_format, input int eshift);
      int limit;
      int shift;
      limit = layer_format ? 127 : 255;
      shift = layer_format ? eshift + 1 : eshift;
      pair.layer_format = layer_format;
      pair.energy_a     = pair.raw_energy_a >> shift;
      pair.energy_b     = pair.raw_energy_b >> shift;
      if (pair.energy_a > limit) pair.energy_a = limit;
      if (pair.energy_b > limit) pair.energy_b = limit;
      pair.word         = {pair.kind, 15'(pair.crystal_a), 15'(pair.crystal_b), 16'(pair.tof),
                           8'(pair.energy_a), 8'(pair.energy_b)};
      if (layer_format) begin
        pair.word[LM_LAYER_A_BIT] = pair.layer_a;
        pair.word[LM_LAYER_B_BIT] = pair.layer_b;
      end
    endfunction

    // singles in merged order
    function void accept(m_single_t s);
      if (group.size() > 0 && time_diff(s.ts, t_open) >= longint'(cfg.window) * 4096) begin
        close_group();
      end
      if (group.size() == 0) begin
        t_open  = s.ts;
        winner  = -1;
        partner = -1;
      end else if (group.size() == GROUP_SIZE) begin
        count_member(s, COINC_CNT_OVF_LOCAL, COINC_CNT_OVF_IMPORT);
        return;
      end
      foreach (group[i]) begin
        if (valid_pair(group[i], s)) begin
          if (winner < 0 || i < winner) begin
            winner  = i;
            partner = group.size();
          end
          break;
        end
      end
      group.push_back(s);
    endfunction

    // whole stream, then the last group
    function void accept_stream(m_single_t q[$]);
      foreach (q[i]) accept(q[i]);
      close_group();
    endfunction

    // Delayed input from the merged stream: import singles as they are, local
    // singles shifted by DELAY_OFFSET, merged in time order with equal times
    // local first. The delay FIFO and import queue are taken as never full.
    function void delayed_input(m_single_t merged[$], output m_single_t q[$]);
      m_single_t shifted[$];
      m_single_t imports[$];
      q.delete();
      foreach (merged[i]) begin
        if (merged[i].origin == 0) begin
          shifted.push_back(merged[i]);
          shifted[$].ts = (merged[i].ts + (longint'(cfg.delay_offset) << FRAC_W)) & TIME_MASK;
        end else begin
          imports.push_back(merged[i]);
        end
      end
      while (shifted.size() > 0 || imports.size() > 0) begin
        if (imports.size() == 0 ||
            (shifted.size() > 0 && time_diff(shifted[0].ts, imports[0].ts) <= 0)) begin
          q.push_back(shifted.pop_front());
        end else begin
          q.push_back(imports.pop_front());
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // List-mode compression: settings, records, packer and decoder
  // ---------------------------------------------------------------------------
  // settings of a run as the format word carries them, widths and flush as used
  typedef struct {
    bit compress;
    bit layer_format;
    int sector;
    int eshift;
    int tof_shift;
    int tof_short;
    bit e_drop;
    int e_short;
    int e_base;
    int flush;
    bit walk;
  } pack_settings_t;

  // record bits right-aligned, the first bit written at bits[length-1]
  typedef struct {
    bit [PACK_RECORD_MAX-1:0] bits;
    int                       length;
  } pack_record_t;

  // one step of a packer sequence
  typedef struct {
    bit           flush;
    pack_record_t record;
  } pack_item_t;

  // a word of the plain-equivalent stream
  typedef struct {
    bit [LM_W-1:0]  word;
    bit             from_record;
    int             source;
    int             words_touched;
    int             words_completed;
    bit             begins_word;
    bit             ends_at_word_end;
    bit [2:0]       long_codes;
    pack_record_t   record;
    pack_settings_t settings;
  } pack_plain_t;

  typedef class brg_packer;
  typedef class brg_pack_decoder;

  class brg_pack_codec;

    // standard format, uncompressed: the stream from reset until the first format word
    static function pack_settings_t plain_settings(int eshift = int'(RST_LM_ESHIFT));
      pack_settings_t s;
      s = settings(0, 0, 0, eshift, 0, int'(RST_LM_TOF_SHORT), 0, int'(RST_LM_E_SHORT), 0,
                   int'(RST_LM_FLUSH));
      return s;
    endfunction

    // register values as written, clamped as the block uses them
    static function pack_settings_t settings(bit compress, bit layer_format, int sector,
                                             int eshift, int tof_shift, int tof_short, bit e_drop,
                                             int e_short, int e_base, int flush);
      pack_settings_t s;
      s.compress     = compress;
      s.layer_format = layer_format;
      s.sector       = sector & 15;
      s.eshift       = eshift & 15;
      s.tof_shift    = tof_shift & 7;
      s.tof_short    = tof_short & 15;
      s.e_drop       = e_drop;
      s.e_short      = e_short & 7;
      s.e_base       = e_base & 255;
      s.flush        = flush & 16'hffff;
      if (s.tof_short < PACK_TOF_SHORT_MIN) s.tof_short = PACK_TOF_SHORT_MIN;
      if (s.e_short < PACK_E_SHORT_MIN) s.e_short = PACK_E_SHORT_MIN;
      if (s.flush == 0) s.flush = 1;
      s.walk         = 0;
      return s;
    endfunction

    static function string text(pack_settings_t s);
      return $sformatf("packed %0b layer %0b sector %0d eshift %0d S_t %0d W_t %0d drop %0b W_e %0d B_e %0d flush %0d walk %0b",
                       s.compress, s.layer_format, s.sector, s.eshift, s.tof_shift, s.tof_short,
                       s.e_drop, s.e_short, s.e_base, s.flush, s.walk);
    endfunction

    // ---- format word ------------------------------------------------------------
    static function bit [LM_W-1:0] format_word(pack_settings_t s);
      bit [LM_W-1:0] w;
      w = '0;
      w[63:62]                             = LM_TAG;
      w[61:58]                             = TAG_FORMAT;
      w[TAG_FORMAT_BIT]                    = s.layer_format;
      w[TAG_PACKED_BIT]                    = s.compress;
      w[FMT_SECTOR_LSB+:4]                 = 4'(s.sector);
      w[FMT_ESHIFT_LSB+:4]                 = 4'(s.eshift);
      w[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W] = PACK_TOF_SHIFT_W'(s.tof_shift);
      w[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W] = PACK_TOF_SHORT_W'(s.tof_short);
      w[FMT_E_DROP_BIT]                    = s.e_drop;
      w[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]   = PACK_E_SHORT_W'(s.e_short);
      w[FMT_E_BASE_LSB+:PACK_E_BASE_W]     = PACK_E_BASE_W'(s.e_base);
      w[FMT_FLUSH_LSB+:PACK_FLUSH_W]       = PACK_FLUSH_W'(s.flush);
      w[FMT_WALK_BIT]                      = s.walk;
      return w;
    endfunction

    static function bit is_format_word(bit [LM_W-1:0] w);
      return w[63:62] == LM_TAG && w[61:58] == TAG_FORMAT;
    endfunction

    // fields of a format word; 0 when a reserved bit is set or a width is out of range
    static function bit parse_format(bit [LM_W-1:0] w, output pack_settings_t s);
      bit [LM_W-1:0] fields;
      s.compress     = w[TAG_PACKED_BIT];
      s.layer_format = w[TAG_FORMAT_BIT];
      s.sector       = int'(w[FMT_SECTOR_LSB+:4]);
      s.eshift       = int'(w[FMT_ESHIFT_LSB+:4]);
      s.tof_shift    = int'(w[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W]);
      s.tof_short    = int'(w[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W]);
      s.e_drop       = w[FMT_E_DROP_BIT];
      s.e_short      = int'(w[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]);
      s.e_base       = int'(w[FMT_E_BASE_LSB+:PACK_E_BASE_W]);
      s.flush        = int'(w[FMT_FLUSH_LSB+:PACK_FLUSH_W]);
      s.walk         = w[FMT_WALK_BIT];
      fields = format_word(s);
      return fields == w && s.tof_short >= PACK_TOF_SHORT_MIN && s.e_short >= PACK_E_SHORT_MIN &&
             s.flush != 0;
    endfunction

    // ---- records ----------------------------------------------------------------
    static function void append(ref pack_record_t r, input longint unsigned value, input int n);
      for (int i = n - 1; i >= 0; i--) begin
        r.bits = {r.bits[PACK_RECORD_MAX-2:0], value[i]};
        r.length++;
      end
    endfunction

    static function int energy_value(bit [LM_W-1:0] word, bit member_b, bit layer_format);
      if (layer_format) return member_b ? int'(word[6:0]) : int'(word[14:8]);
      return member_b ? int'(word[7:0]) : int'(word[15:8]);
    endfunction

    static function void append_energy(ref pack_record_t r, input int v, input pack_settings_t s);
      int d;
      d = v - s.e_base;
      if (d >= 0 && d < (1 << s.e_short)) begin
        append(r, 0, 1);
        append(r, longint'(d), s.e_short);
      end else begin
        append(r, 1, 1);
        append(r, longint'(v), s.layer_format ? LM_DOI_ENERGY_W : LM_ENERGY_W);
      end
    endfunction

    // The plain word's crystal whose sector is SECTOR_ID is the local one, crystal A
    // when both are. A word with neither gives a record of length 0.
    static function pack_record_t encode(bit [LM_W-1:0] word, bit delayed, pack_settings_t s);
      pack_record_t r;
      int crystal_a;
      int crystal_b;
      int local_crystal;
      int remote_crystal;
      int t;
      r.bits   = '0;
      r.length = 0;
      crystal_a = int'(word[61:47]);
      crystal_b = int'(word[46:32]);
      if ((crystal_a >> 11) == s.sector) begin
        local_crystal  = crystal_a;
        remote_crystal = crystal_b;
      end else if ((crystal_b >> 11) == s.sector) begin
        local_crystal  = crystal_b;
        remote_crystal = crystal_a;
      end else begin
        return r;
      end
      append(r, 1, 1);
      append(r, longint'(delayed), 1);
      append(r, longint'(local_crystal & 11'h7ff), 11);
      append(r, longint'(remote_crystal), CRYSTAL_W);
      if (s.layer_format) begin
        append(r, longint'(word[LM_LAYER_A_BIT]), 1);
        append(r, longint'(word[LM_LAYER_B_BIT]), 1);
      end
      t = sext(int'(word[31:16]), TOF_W) >>> s.tof_shift;
      if (t >= -(1 << (s.tof_short - 1)) && t < (1 << (s.tof_short - 1))) begin
        append(r, 0, 1);
        append(r, longint'(t), s.tof_short);
      end else begin
        append(r, 1, 1);
        append(r, longint'(t), TOF_W);
      end
      if (!s.e_drop) begin
        append_energy(r, energy_value(word, 0, s.layer_format), s);
        append_energy(r, energy_value(word, 1, s.layer_format), s);
      end
      return r;
    endfunction

    // bits a record needs, from the bits read so far
    static function int record_needs(bit b[$], pack_settings_t s);
      int n;
      int v_width;
      n = 2 + 11 + CRYSTAL_W + (s.layer_format ? 2 : 0);
      if (b.size() <= n) return n + 1;
      n += 1 + (b[n] ? TOF_W : s.tof_short);
      if (s.e_drop) return n;
      v_width = s.layer_format ? LM_DOI_ENERGY_W : LM_ENERGY_W;
      for (int e = 0; e < 2; e++) begin
        if (b.size() <= n) return n + 1;
        n += 1 + (b[n] ? v_width : s.e_short);
      end
      return n;
    endfunction

    static function longint unsigned field(bit b[$], ref int pos, input int n);
      longint unsigned v;
      v = 0;
      for (int i = 0; i < n; i++) begin
        v = (v << 1) | longint'(b[pos]);
        pos++;
      end
      return v;
    endfunction

    static function int read_energy(bit b[$], ref int pos, input pack_settings_t s);
      int v_width;
      v_width = s.layer_format ? LM_DOI_ENERGY_W : LM_ENERGY_W;
      if (field(b, pos, 1)) return int'(field(b, pos, v_width));
      return (s.e_base + int'(field(b, pos, s.e_short))) & ((1 << v_width) - 1);
    endfunction

    // long codes of a whole record: TOF in bit 2, energy A in bit 0, energy B in bit 1
    static function bit [2:0] record_codes(bit b[$], pack_settings_t s);
      bit [2:0] codes;
      int n;
      int v_width;
      codes = '0;
      n = 2 + 11 + CRYSTAL_W + (s.layer_format ? 2 : 0);
      codes[2] = b[n];
      n += 1 + (b[n] ? TOF_W : s.tof_short);
      if (s.e_drop) return codes;
      v_width = s.layer_format ? LM_DOI_ENERGY_W : LM_ENERGY_W;
      codes[0] = b[n];
      n += 1 + (b[n] ? v_width : s.e_short);
      codes[1] = b[n];
      return codes;
    endfunction

    // plain-equivalent word of one whole record
    static function bit [LM_W-1:0] record_word(bit b[$], pack_settings_t s);
      bit [LM_W-1:0] w;
      int pos;
      int local_crystal;
      int remote_crystal;
      int crystal_a;
      int crystal_b;
      bit layer_a;
      bit layer_b;
      int t;
      int energy_a;
      int energy_b;
      pos = 1;
      w = '0;
      w[63:62] = field(b, pos, 1) ? LM_DELAYED : LM_PROMPT;
      local_crystal  = (s.sector << 11) | int'(field(b, pos, 11));
      remote_crystal = int'(field(b, pos, CRYSTAL_W));
      crystal_a = (local_crystal <= remote_crystal) ? local_crystal : remote_crystal;
      crystal_b = (local_crystal <= remote_crystal) ? remote_crystal : local_crystal;
      layer_a = 0;
      layer_b = 0;
      if (s.layer_format) begin
        layer_a = b[pos];
        layer_b = b[pos + 1];
        pos += 2;
      end
      if (field(b, pos, 1)) t = sext(int'(field(b, pos, TOF_W)), TOF_W);
      else t = sext(int'(field(b, pos, s.tof_short)), s.tof_short);
      energy_a = 0;
      energy_b = 0;
      if (!s.e_drop) begin
        energy_a = read_energy(b, pos, s);
        energy_b = read_energy(b, pos, s);
      end
      w[61:47] = 15'(crystal_a);
      w[46:32] = 15'(crystal_b);
      w[31:16] = 16'(t << s.tof_shift);
      if (s.layer_format) begin
        w[LM_LAYER_A_BIT] = layer_a;
        w[14:8]           = 7'(energy_a);
        w[LM_LAYER_B_BIT] = layer_b;
        w[6:0]            = 7'(energy_b);
      end else begin
        w[15:8] = 8'(energy_a);
        w[7:0]  = 8'(energy_b);
      end
      return w;
    endfunction

    // A coincidence word less the fields that the settings lose: the low S_t TOF
    // bits, and the energies with LM_E_DROP (the layer bits stay).
    static function bit [LM_W-1:0] mask(bit [LM_W-1:0] word, pack_settings_t s);
      if (!s.compress || word[63:62] inside {LM_TAG, LM_SNAPSHOT}) return word;
      word[16+:8] = word[16+:8] & ~8'((1 << s.tof_shift) - 1);
      if (s.e_drop) begin
        if (s.layer_format) begin
          word[14:8] = '0;
          word[6:0]  = '0;
        end else begin
          word[15:0] = '0;
        end
      end
      return word;
    endfunction

    // a model pair in the format and settings of the run that writes it
    static function bit [LM_W-1:0] expected_word(m_pair_t pair, pack_settings_t s);
      brg_coinc_model::format_word(pair, s.layer_format, s.eshift);
      return mask(pair.word, s);
    endfunction

    // ---- whole sequences ---------------------------------------------------------
    static function void pack(pack_item_t items[$], output bit [LM_W-1:0] words[$]);
      brg_packer p;
      p = new();
      foreach (items[i]) begin
        if (items[i].flush) p.flush();
        else p.add(items[i].record);
      end
      words = p.words;
    endfunction

    static function void decode(bit [LM_W-1:0] words[$], output pack_plain_t plain[$],
                                output string errors[$]);
      brg_pack_decoder d;
      d = new();
      foreach (words[i]) d.take(words[i], i);
      plain  = d.out;
      errors = d.errors;
    endfunction
  endclass

  // Packed words from records and flush points, with the counts the coverage needs
  class brg_packer;
    bit [PACK_PAYLOAD_W-1:0] payload;
    int                      fill;
    bit                      start;
    bit [LM_W-1:0]           words[$];
    int                      records;
    int                      splits;
    int                      double_completions;
    int                      exact_ends;
    int                      flushes;

    function new();
      reset();
    endfunction

    function void reset();
      payload = '0;
      fill    = 0;
      start   = 0;
      records = 0;
      splits  = 0;
      double_completions = 0;
      exact_ends = 0;
      flushes = 0;
      words.delete();
    endfunction

    function void emit();
      words.push_back({LM_PROMPT, start, payload});
      payload = '0;
      fill    = 0;
    endfunction

    function void add(pack_record_t r);
      int completed;
      int touched;
      completed = 0;
      touched   = 1;
      for (int i = r.length - 1; i >= 0; i--) begin
        if (fill == 0) begin
          start = (i == r.length - 1);
          if (i != r.length - 1) touched++;
        end
        payload[PACK_PAYLOAD_W-1-fill] = r.bits[i];
        fill++;
        if (fill == PACK_PAYLOAD_W) begin
          emit();
          completed++;
          if (i == 0) exact_ends++;
        end
      end
      records++;
      if (touched > 1) splits++;
      if (completed == 2) double_completions++;
    endfunction

    function void flush();
      if (fill == 0) return;
      flushes++;
      emit();
    endfunction

    // bits left in the partial word
    function int room();
      return PACK_PAYLOAD_W - fill;
    endfunction
  endclass

  // Plain-equivalent stream from list-mode words in stream order. Settings come from
  // each format word; packed words are read by the padding and break rules.
  class brg_pack_decoder;
    pack_settings_t settings;
    bit             pending[$];
    int             pending_source;
    int             pending_touched;
    bit             synced;
    pack_plain_t    out[$];
    string          errors[$];
    int             records;
    int             packed_words;
    int             padded_words;
    int             format_words;
    int             breaks;
    int             splits;
    int             double_completions;
    int             exact_ends;
    int             pending_ends;
    bit             pending_begins;
    int             padded_sources[$];

    function new(int eshift = int'(RST_LM_ESHIFT));
      reset(eshift);
      records = 0;
      packed_words = 0;
      padded_words = 0;
      format_words = 0;
      breaks = 0;
      splits = 0;
      double_completions = 0;
      exact_ends = 0;
    endfunction

    // a reset of the block: plain settings, incomplete record lost
    function void reset(int eshift = int'(RST_LM_ESHIFT));
      settings = brg_pack_codec::plain_settings(eshift);
      pending.delete();
      pending_touched = 0;
      pending_ends    = 0;
      synced = 1;
    endfunction

    // decoding from a word in the middle of a stream waits for a start flag
    function void begin_unsynced(pack_settings_t s);
      settings = s;
      pending.delete();
      synced = 0;
    endfunction

    function void pass(bit [LM_W-1:0] w, int index);
      pack_plain_t p;
      p.word             = w;
      p.from_record      = 0;
      p.source           = index;
      p.words_touched    = 0;
      p.words_completed  = 0;
      p.begins_word      = 0;
      p.ends_at_word_end = 0;
      p.long_codes       = '0;
      p.record.bits      = '0;
      p.record.length    = 0;
      p.settings         = settings;
      out.push_back(p);
    endfunction

    function void take(bit [LM_W-1:0] w, int index);
      pack_settings_t s;
      if (brg_pack_codec::is_format_word(w)) begin
        format_words++;
        if (!brg_pack_codec::parse_format(w, s)) begin
          errors.push_back($sformatf("word %0d: format word %016h with reserved bits set or a field out of range",
                                     index, w));
        end
        if (pending.size() > 0) begin
          errors.push_back($sformatf("word %0d: format word %016h while a record of %0d bits is incomplete",
                                     index, w, pending.size()));
        end
        pending.delete();
        synced   = 1;
        settings = s;
        pass(w, index);
      end else if (settings.compress && w[63:62] == LM_PROMPT) begin
        take_packed(w, index);
      end else begin
        if (settings.compress && w[63:62] == LM_DELAYED) begin
          errors.push_back($sformatf("word %0d: delayed word %016h in compressed mode", index, w));
        end
        pass(w, index);
      end
    endfunction

    // A record coded again from its own decoded word gives the same bits only when every
    // code was short where the value fits and the local member was taken by the rule.
    function void canonical_check(pack_plain_t p, int index);
      pack_record_t again;
      again = brg_pack_codec::encode(p.word, p.word[62], settings);
      if (again.length != p.record.length || again.bits != p.record.bits) begin
        errors.push_back($sformatf("word %0d: record of %0d bits %016h is not coded as the rule codes its word %016h (%0d bits %016h)",
                                   index, p.record.length, 64'(p.record.bits), p.word,
                                   again.length, 64'(again.bits)));
      end
    endfunction

    function void take_packed(bit [LM_W-1:0] w, int index);
      int pos;
      pack_plain_t p;
      packed_words++;
      if (!synced) begin
        if (!w[PACK_START_BIT]) return;
        synced = 1;
      end
      if (w[PACK_START_BIT] && pending.size() > 0) begin
        breaks++;
        errors.push_back($sformatf("word %0d: start flag while a record of %0d bits is incomplete (break)",
                                   index, pending.size()));
        pending.delete();
      end
      if (!w[PACK_START_BIT] && pending.size() == 0) begin
        errors.push_back($sformatf("word %0d: packed word %016h continues no record", index, w));
        synced = 0;
        return;
      end
      if (pending.size() > 0) pending_touched++;
      pos = PACK_PAYLOAD_W - 1;
      while (pos >= 0) begin
        if (pending.size() == 0) begin
          if (!w[pos]) begin
            padded_words++;
            padded_sources.push_back(index);
            if ((w & ((64'd1 << (pos + 1)) - 1)) != 0) begin
              errors.push_back($sformatf("word %0d: packed word %016h has padding that is not zero from bit %0d",
                                         index, w, pos));
            end
            break;
          end
          pending_touched = 1;
          pending_ends    = 0;
          pending_begins  = (pos == PACK_PAYLOAD_W - 1);
        end
        pending.push_back(w[pos]);
        if (pos == 0) pending_ends++;
        pos--;
        if (pending.size() == brg_pack_codec::record_needs(pending, settings)) begin
          p.word             = brg_pack_codec::record_word(pending, settings);
          p.from_record      = 1;
          p.source           = index;
          p.words_touched    = pending_touched;
          p.words_completed  = pending_ends;
          p.begins_word      = pending_begins;
          p.ends_at_word_end = (pos < 0);
          p.long_codes       = brg_pack_codec::record_codes(pending, settings);
          p.settings         = settings;
          p.record.bits      = '0;
          p.record.length    = pending.size();
          foreach (pending[k]) p.record.bits[pending.size()-1-k] = pending[k];
          canonical_check(p, index);
          out.push_back(p);
          records++;
          if (pending_touched > 1) splits++;
          if (pending_ends == 2) double_completions++;
          if (pos < 0) exact_ends++;
          pending.delete();
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Sorter: ordered release at (now - L) << 12, early release, late drops
  // ---------------------------------------------------------------------------
  localparam int SORT_DEPTH   = 32;
  localparam int EXPORT_DEPTH = 8;

  // Clocks after the first due clock within which the release of a partial head can
  // still wait for its pair check
  localparam int ICS_RELEASE_SPREAD = 3;

  // registers that the pair check reads when it reloads
  typedef struct {
    int              e_low;
    int              e_high;
    int              ics_window;
    bit [63:0]       ics_adj;
  } m_check_t;

  function automatic m_check_t check_values(brg_model_cfg cfg);
    return '{cfg.e_low, cfg.e_high, cfg.ics_window, cfg.ics_adj};
  endfunction

  // scatter recovery: the opener and the entry after it
  function automatic bit ics_joinable(m_check_t c, m_single_t opener, m_single_t candidate);
    int sum;
    int a;
    int b;
    sum = opener.energy + candidate.energy;
    a   = (opener.crystal >> 8) & 7;
    b   = (candidate.crystal >> 8) & 7;
    // adjacency is the symmetric closure of the rows, diagonal ignored
    return candidate.partial && a != b && (c.ics_adj[8*a+b] || c.ics_adj[8*b+a]) &&
           time_diff(candidate.ts, opener.ts) <= longint'(c.ics_window) * 4096 &&
           sum >= c.e_low && sum <= c.e_high;
  endfunction

  // the recovered single: opener's time, summed energy, crystal and layer of the larger
  // deposit (the opener's on a tie); the time comes from the opener's trigger
  function automatic m_single_t ics_join(m_single_t opener, m_single_t candidate);
    m_single_t joined;
    joined        = opener;
    joined.energy = opener.energy + candidate.energy;
    if (candidate.energy > opener.energy) begin
      joined.crystal = candidate.crystal;
      joined.layer   = candidate.layer;
    end
    joined.partial    = 0;
    joined.recovered  = 1;
    joined.partner_id = candidate.trig_id;
    return joined;
  endfunction

  class brg_sort_model;
    brg_model_cfg    cfg;
    m_single_t       held[$];
    m_single_t       released[$];
    m_single_t       unpaired[$];
    longint unsigned last;
    bit              last_valid;
    int              late;
    int              early;
    int              ics_recovered;
    int              ics_unpaired;

    // partial releases whose outcome depends on clock detail, and the now of the
    // last insert at place 0 or 1
    int              ics_unknown;
    bit              front_valid;
    longint unsigned front_now;
    bit              due_release_valid;
    longint unsigned due_release_now;

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
      reset();
    endfunction

    function void reset();
      held.delete();
      released.delete();
      unpaired.delete();
      last_valid    = 0;
      late          = 0;
      early         = 0;
      ics_recovered = 0;
      ics_unpaired  = 0;
      ics_unknown   = 0;
      front_valid   = 0;
      due_release_valid = 0;
    endfunction

    function void time_load();
      last_valid = 0;
    endfunction

    function longint unsigned due_time(longint unsigned now);
      return ((now - longint'(cfg.sort_latency)) & COARSE_MASK) << FRAC_W;
    endfunction

    // first now at which an entry is due
    function longint unsigned due_now(m_single_t s);
      return ((s.ts + 4095) >> FRAC_W) + longint'(cfg.sort_latency);
    endfunction

    // A released partial joins the entry after it or is dropped, and in both cases the
    // beat that leaves (recovered single or watermark) is at its time.
    function void release_oldest(bit pair_check_ready = 1);
      m_single_t head;
      head = held.pop_front();
      if (head.partial) begin
        if (pair_check_ready && held.size() > 0 && ics_joinable(check_values(cfg), head, held[0])) begin
          released.push_back(ics_join(head, held.pop_front()));
          ics_recovered++;
        end else begin
          unpaired.push_back(head);
          ics_unpaired++;
        end
      end else begin
        released.push_back(head);
      end
      if (!last_valid || time_diff(head.ts, last) > 0) last = head.ts;
      last_valid = 1;
    endfunction

    // a watermark as it left the sorter, up to the clock of the next arrival
    function void watermark(longint unsigned ts);
      if (!last_valid || time_diff(ts, last) > 0) last = ts;
      last_valid = 1;
    endfunction

    // Every due entry leaves before the next arrival, which is exact while singles
    // arrive later than the due time by more than the release delay. A due partial
    // head whose release may still be waiting for its pair check when a single
    // arrives is counted in ics_unknown.
    function void arrive(m_single_t s, longint unsigned now);
      longint unsigned due;
      int place;
      int removed;
      bit ready;
      due = due_time(now);
      while (held.size() > 0 && time_diff(held[0].ts, due) <= 0) begin
        if (held[0].partial &&
            coarse_diff(now, due_now(held[0])) <= ICS_RELEASE_SPREAD + 2) ics_unknown++;
        due_release_valid = 1;
        due_release_now   = due_now(held[0]);
        release_oldest();
      end
      if (last_valid && time_diff(s.ts, last) < 0) begin
        late++;
        return;
      end

      place = held.size();
      foreach (held[j]) begin
        if (time_diff(held[j].ts, s.ts) > 0) begin
          place = j;
          break;
        end
      end

      // A forced release takes its candidate from the entries held before the arrival,
      // and cannot wait: an arriving partial older than every held entry, and a partial
      // head whose two oldest entries changed in the previous clock, leave unpaired. A
      // due release of an earlier clock may also have changed them, which the model
      // does not time, so such a release counts in ics_unknown.
      if (held.size() == SORT_DEPTH) begin
        if (time_diff((place == 0) ? s.ts : held[0].ts, due) > 0) early++;
        if (place == 0) begin
          held.push_front(s);
          release_oldest(0);
        end else begin
          ready = 1;
          if (held[0].partial) begin
            if (front_valid && coarse_diff(now, front_now) == 1) ready = 0;
            else if (due_release_valid && coarse_diff(now, due_release_now) >= 2 &&
                     coarse_diff(now, due_release_now) <= ICS_RELEASE_SPREAD + 3) ics_unknown++;
          end
          removed = held.size();
          release_oldest(ready);
          removed -= held.size();
          held.insert((place > removed) ? place - removed : 0, s);
        end
      end else begin
        held.insert(place, s);
      end
      if (place <= 1) begin
        front_valid = 1;
        front_now   = now;
      end
    endfunction

    function void drain();
      while (held.size() > 0) release_oldest();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Export: FIFO, output register and pending watermark
  // ---------------------------------------------------------------------------
  typedef struct {
    bit              wm;
    longint unsigned ts;
  } m_beat_t;

  class brg_export_model;
    m_beat_t         queue[$];
    bit              pending_valid;
    longint unsigned pending;
    int              drops;
    int              drops_behind_pending;
    int              pending_sent;

    function new();
      reset();
    endfunction

    function void reset();
      queue.delete();
      pending_valid        = 0;
      drops                = 0;
      drops_behind_pending = 0;
      pending_sent         = 0;
    endfunction

    // The output register holds one beat beside the FIFO.
    function bit full();
      return queue.size() >= EXPORT_DEPTH + 1;
    endfunction

    // a sorter beat
    function void push(bit wm, longint unsigned ts);
      if (!full()) begin
        if (!wm) pending_valid = 0;
        queue.push_back('{wm, ts});
      end else if (wm) begin
        pending       = ts;
        pending_valid = 1;
      end else begin
        drops++;
        if (pending_valid) drops_behind_pending++;
      end
    endfunction

    // a transfer on the export, after which the pending watermark takes the freed entry
    function bit pop(output m_beat_t beat);
      if (queue.size() == 0) return 0;
      beat = queue.pop_front();
      if (pending_valid) begin
        queue.push_back('{1'b1, pending});
        pending_valid = 0;
        pending_sent++;
      end
      return 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Imports and merge: order checks, discards, stale marks, merged order
  // ---------------------------------------------------------------------------
  // An import beat is kept, dropped, or left open where its fate depends on
  // when the merge output time passes it. An open single is settled by the
  // merge output, an open watermark only bounds IMPORT_ORDER.
  typedef enum int {
    M_IMPORT_KEEP,
    M_IMPORT_DROP,
    M_IMPORT_OPEN,
    M_IMPORT_DISCARD
  } m_import_e;

  class brg_merge_model;
    brg_model_cfg    cfg;

    // Clocks for a kept beat of a stale import to reach its leaf and rejoin,
    // and the spread of the stale mark after its condition first holds.
    int              rejoin_clocks = 64;
    int              mark_first    = 1;
    int              mark_last     = 6;

    // merge output time and the latest local beat, as observed
    bit              out_valid;
    longint unsigned out_time;
    bit              local_valid;
    longint unsigned local_max;
    longint unsigned now;
    longint unsigned clock;
    bit              run;

    // per import
    bit              enabled[NUM_IMPORTS];
    bit              last_valid[NUM_IMPORTS];
    longint unsigned last[NUM_IMPORTS];
    bit              stale[NUM_IMPORTS];
    longint unsigned start_now[NUM_IMPORTS];
    longint unsigned busy_until[NUM_IMPORTS];
    int              waiting[NUM_IMPORTS];
    bit              due_open[NUM_IMPORTS];
    bit              mark_missed[NUM_IMPORTS];
    bit              due_valid[NUM_IMPORTS];
    longint unsigned due_clock[NUM_IMPORTS];
    bit              rejoin_valid[NUM_IMPORTS];
    longint unsigned rejoin_by[NUM_IMPORTS];
    bit              rejoin_time_valid[NUM_IMPORTS];
    longint unsigned rejoin_time[NUM_IMPORTS];
    int              open_beats[NUM_IMPORTS];
    int              open_marks[NUM_IMPORTS];

    // results
    m_single_t       kept[NUM_IMPORTS][$];
    m_single_t       open_singles[$];
    int              open_dropped;
    int              open_watermarks;
    int              import_singles;
    int              import_discard;
    int              import_order;
    int              stale_marks;
    string           errors[$];

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
      reset(0, 0);
    endfunction

    function void reset(longint unsigned now, longint unsigned clock);
      this.now   = now;
      this.clock = clock;
      out_valid   = 0;
      local_valid = 0;
      run         = cfg.run;
      foreach (kept[i]) begin
        kept[i].delete();
        enabled[i]    = cfg.import_enable[i];
        stale[i]      = 0;
        open_beats[i] = 0;
        open_marks[i] = 0;
        restart(i);
      end
      clear_results();
    endfunction

    // results start again, the merge state stays
    function void clear_results();
      foreach (kept[i]) kept[i].delete();
      open_singles.delete();
      errors.delete();
      open_dropped    = 0;
      open_watermarks = 0;
      import_singles  = 0;
      import_discard  = 0;
      import_order    = 0;
      stale_marks     = 0;
    endfunction

    // RUN rising, EN set, a time load and reset restart since_start
    function void restart(int i);
      last_valid[i]   = 0;
      start_now[i]    = now;
      busy_until[i]   = clock;
      waiting[i]      = 0;
      due_open[i]     = 0;
      due_valid[i]    = 0;
      mark_missed[i]  = 0;
      rejoin_valid[i] = 0;
      rejoin_time_valid[i] = 0;
    endfunction

    function void error(string message);
      errors.push_back($sformatf("clock %0d: %s", clock, message));
    endfunction

    function void time_load();
      out_valid   = 0;
      local_valid = 0;
      foreach (enabled[i]) restart(i);
    endfunction

    // ---- observed inputs ----------------------------------------------------
    // one clock, with the time base and register values in force at its edge
    function void step(longint unsigned now, longint unsigned clock);
      this.now   = now;
      this.clock = clock;
      foreach (enabled[i]) begin
        if ((cfg.run && !run) || (cfg.import_enable[i] && !enabled[i])) restart(i);
        enabled[i] = cfg.import_enable[i];
      end
      run = cfg.run;
      foreach (enabled[i]) check_due(i);
    endfunction

    // a beat of the local input
    function void local_beat(longint unsigned ts);
      if (!local_valid || time_diff(ts, local_max) > 0) local_max = ts;
      local_valid = 1;
    endfunction

    // a merge output beat, which settles the open singles it reaches or passes
    function void merged_beat(bit wm, longint unsigned ts, int origin);
      bit matched;
      matched   = 0;
      out_valid = 1;
      out_time  = ts;
      for (int n = open_singles.size() - 1; n >= 0; n--) begin
        if (!wm && !matched && origin == open_singles[n].origin && ts == open_singles[n].ts) begin
          settle_kept(open_singles[n]);
          open_singles.delete(n);
          matched = 1;
        end else if (time_diff(ts, open_singles[n].ts) > 0) begin
          open_dropped++;
          open_beats[open_singles[n].origin - 1]--;
          open_singles.delete(n);
        end
      end
      if (!wm && origin > 0) begin
        if (!matched && waiting[origin - 1] > 0) waiting[origin - 1]--;
        busy_until[origin - 1] = clock;
      end
    endfunction

    function void settle_kept(m_single_t s);
      int i;
      i = s.origin - 1;
      open_beats[i]--;
      kept[i].push_back(s);
      if (!last_valid[i] || time_diff(s.ts, last[i]) > 0) last[i] = s.ts;
      last_valid[i] = 1;
    endfunction

    // the stale flags as observed in one clock
    function void stale_flags(bit [NUM_IMPORTS-1:0] flags);
      foreach (stale[i]) begin
        if (flags[i] && !stale[i]) begin
          if (!mark_missed[i] && (!due_valid[i] || clock < due_clock[i] + mark_first ||
                                  clock > due_clock[i] + mark_last)) begin
            error($sformatf("import %0d marked stale with no due mark (due %0d at clock %0d)", i,
                            due_valid[i], due_clock[i]));
          end
          stale[i]       = 1;
          due_open[i]    = 0;
          mark_missed[i] = 0;
          stale_marks++;
        end else if (!flags[i] && stale[i]) begin
          if (!rejoin_time_valid[i] && open_beats[i] == 0) begin
            error($sformatf("import %0d left the stale state with no beat to rejoin on", i));
          end
          stale[i]        = 0;
          rejoin_valid[i] = 0;
          open_beats[i]  -= open_marks[i];
          open_marks[i]   = 0;
          if (rejoin_time_valid[i] &&
              (!last_valid[i] || time_diff(rejoin_time[i], last[i]) > 0)) begin
            last[i]       = rejoin_time[i];
            last_valid[i] = 1;
          end
          rejoin_time_valid[i] = 0;
          due_valid[i]    = 0;
          busy_until[i]   = clock;
        end
      end
    endfunction

    // ---- stale condition ----------------------------------------------------
    // Starved needs every kept single emitted and the latest beat consumed.
    function void check_due(int i);
      longint unsigned behind;
      bit condition;
      if (stale[i]) begin
        if (rejoin_valid[i] && clock > rejoin_by[i]) begin
          error($sformatf("import %0d did not rejoin on a beat above the merge output", i));
          rejoin_valid[i] = 0;
        end
        return;
      end
      if (!run || !enabled[i] || mark_missed[i]) return;
      if (due_open[i]) begin
        if (clock > due_clock[i] + mark_last) begin
          error($sformatf("import %0d not marked stale by clock %0d", i, due_clock[i] + mark_last));
          due_open[i]    = 0;
          mark_missed[i] = 1;
        end
        return;
      end
      if (waiting[i] > 0 || open_beats[i] > 0 || clock <= busy_until[i]) return;
      if (last_valid[i]) begin
        behind    = ((now - longint'(cfg.sort_latency) - longint'(cfg.stale_limit)) & COARSE_MASK)
                    << FRAC_W;
        condition = time_diff(last[i], behind) < 0;
      end else begin
        condition = coarse_diff(now, start_now[i]) > longint'(cfg.stale_limit);
      end
      if (condition) begin
        due_open[i]  = 1;
        due_valid[i] = 1;
        due_clock[i] = clock;
      end
    endfunction

    // ---- one accepted import beat -------------------------------------------
    function m_import_e import_beat(int i, bit [LINK_W-1:0] data, int seq);
      m_single_t s;
      bit [1:0] kind;
      longint unsigned t;
      longint unsigned safe;
      m_import_e verdict;

      if (!run) begin
        import_discard++;
        return M_IMPORT_DISCARD;
      end
      kind = data[LINK_TYPE_LSB+:2];
      t    = longint'(data[LINK_TIME_LSB+:TIME_W]);
      if (kind == LINK_SINGLE) import_singles++;

      // checks at the head of the leaf
      if (kind != LINK_SINGLE && kind != LINK_WATERMARK) verdict = M_IMPORT_DROP;
      else if (last_valid[i] && time_diff(t, last[i]) < 0) verdict = M_IMPORT_DROP;
      else if (out_valid && time_diff(t, out_time) < 0) verdict = M_IMPORT_DROP;
      else if (due_open[i] || mark_missed[i]) verdict = M_IMPORT_OPEN;
      else if (!stale[i]) verdict = M_IMPORT_KEEP;
      else begin
        // The merge output stays below the local input, which stays below
        // (now - L) << 12 apart from early releases.
        safe = ((now + longint'(rejoin_clocks) - longint'(cfg.sort_latency)) & COARSE_MASK)
               << FRAC_W;
        if (local_valid && time_diff(local_max, safe) > 0) safe = local_max;
        verdict = time_diff(t, safe) >= 0 ? M_IMPORT_KEEP : M_IMPORT_OPEN;
      end

      if (verdict == M_IMPORT_DROP) begin
        import_order++;
        return verdict;
      end
      due_open[i]    = 0;
      mark_missed[i] = 0;
      busy_until[i]  = clock + 4;
      if (stale[i]) begin
        if (verdict == M_IMPORT_KEEP && !rejoin_valid[i]) begin
          rejoin_valid[i] = 1;
          rejoin_by[i]    = clock + longint'(rejoin_clocks);
        end
        if (!rejoin_time_valid[i] || time_diff(t, rejoin_time[i]) > 0) rejoin_time[i] = t;
        rejoin_time_valid[i] = 1;
      end

      s.ts          = t;
      s.crystal     = int'(data[LINK_CRYSTAL_LSB+:CRYSTAL_W]);
      s.energy      = int'(data[LINK_ENERGY_LSB+:ENERGY_W]);
      s.layer       = data[LINK_LAYER_BIT];
      s.origin      = i + 1;
      s.owned       = cfg.import_owned[i];
      s.trig_id     = seq;
      s.trig_coarse = t >> FRAC_W;

      if (verdict == M_IMPORT_OPEN) begin
        open_beats[i]++;
        if (kind == LINK_SINGLE) open_singles.push_back(s);
        else begin
          open_marks[i]++;
          open_watermarks++;
        end
        return verdict;
      end
      if (!last_valid[i] || time_diff(t, last[i]) > 0) last[i] = t;
      last_valid[i] = 1;
      if (kind == LINK_SINGLE) begin
        kept[i].push_back(s);
        waiting[i]++;
      end
      return verdict;
    endfunction

    // ---- expected merge output ----------------------------------------------
    // time order, equal times by input index, then arrival
    function void expected(m_single_t local_kept[$], output m_single_t q[$]);
      m_single_t input_q[MERGE_INPUTS][$];
      int best;
      q.delete();
      input_q[0] = local_kept;
      foreach (kept[i]) begin
        input_q[i+1] = kept[i];
        input_q[i+1].sort(s) with (s.trig_id);
      end
      forever begin
        best = -1;
        foreach (input_q[n]) begin
          if (input_q[n].size() == 0) continue;
          if (best < 0 || time_diff(input_q[n][0].ts, input_q[best][0].ts) < 0) best = n;
        end
        if (best < 0) break;
        q.push_back(input_q[best].pop_front());
      end
    endfunction

    // open watermarks may have been dropped as well
    function int order_min();
      return import_order + open_dropped;
    endfunction

    function int order_max();
      return import_order + open_dropped + open_watermarks + open_singles.size();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Live time: measurements, frames and their list-mode words
  // ---------------------------------------------------------------------------
  localparam int     LIVE_COUNT_MAX = (1 << LT_COUNT_W) - 1;
  localparam int     RS_COUNT_MAX   = (1 << RS_COUNT_W) - 1;
  localparam longint LIVE_WM_TAIL   = 1056 + 16;
  // clocks from a strobe's accept clock to its trigger decision
  localparam longint EDGE_CLOCKS    = 4;

  typedef struct {
    longint          frame;
    bit [63:0]       words[$];
    int              pairs;
    bit              stop_open;
    bit              open_flag;
    bit              stop_flag;
    longint unsigned span;
    longint          dead[NUM_BLOCKS];
    int              singles;
    bit              optional;
    bit              randoms;
    int              estimates;
    int              window;
    int              log2;
    // counted singles of the randoms estimate, by local block and by import and block
    int              local_count[NUM_BLOCKS];
    int              import_count[NUM_IMPORTS][NUM_BLOCKS];
    longint unsigned local_ts[$];
    longint unsigned import_ts[$];
  } m_frame_t;

  class brg_live_measure;
    int              log2;
    int              window;
    bit              randoms;
    int              rise_index;
    longint unsigned open_now;
    longint unsigned last_now;
    bit              fallen;
    bit              exact;
    string           why;
    int              first_id;
    int              end_id;
    longint          dead[longint];
  endclass

  class brg_live_model;
    brg_model_cfg    cfg;
    brg_live_measure measures[$];
    brg_live_measure current;
    bit              idle_known;
    int              rises;
    int              measured_rises;
    string           unknown[$];

    // prediction, built by finish
    m_frame_t        frames[$];
    int              lt_drop;
    int              saturated;

    // dead strobes and strobes seen with RUN set, for the report
    longint          dead_total[NUM_BLOCKS];
    longint          run_strobe_total;

    // last amounts added, for a RUN fall that comes after them in the same clock
    longint unsigned recent_coarse[$];
    longint          recent_key[$];
    int              recent_amount[$];

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
      reset();
    endfunction

    function void reset();
      measures.delete();
      current    = null;
      idle_known = 0;
      rises          = 0;
      measured_rises = 0;
      unknown.delete();
      frames.delete();
      lt_drop    = 0;
      saturated  = 0;
      foreach (dead_total[b]) dead_total[b] = 0;
      run_strobe_total = 0;
      recent_coarse.delete();
      recent_key.delete();
      recent_amount.delete();
    endfunction

    function void cannot_predict(string reason);
      foreach (unknown[i]) if (unknown[i] == reason) return;
      unknown.push_back(reason);
    endfunction

    function bit exact();
      return unknown.size() == 0;
    endfunction

    // STATUS.IDLE read set: the last measurement has closed and its sweeps have ended
    function void idle_seen();
      if (current != null && current.fallen) begin
        measures.push_back(current);
        current = null;
      end
      if (current == null) idle_known = 1;
    endfunction

    // CTRL written with RUN changing; access_now is now of the access clock, and the
    // units see the new value from the clock after it
    function void run_written(bit run, longint unsigned access_now, int next_id);
      if (run) begin
        rises++;
        if (current != null) begin
          measured_rises++;
          current.exact  = 0;
          current.why    = "RUN rose before the measurement was seen closed";
          current.fallen = 0;
          cannot_predict(current.why);
          return;
        end
        if (!cfg.lt_enable) return;
        measured_rises++;
        current            = new();
        current.log2       = cfg.lt_log2_used();
        current.window     = cfg.window;
        current.randoms    = cfg.rs_enable;
        current.rise_index = rises;
        current.open_now = (access_now + 1) & COARSE_MASK;
        current.last_now = current.open_now;
        current.exact    = idle_known;
        current.first_id = next_id;
        current.end_id   = -1;
        if (!idle_known) begin
          current.why = "RUN rose with brg_live not seen idle, the measurement may wait to open";
          cannot_predict(current.why);
        end
        if (current.window < 1 || current.window > 16) begin
          current.exact = 0;
          current.why   = $sformatf("WINDOW %0d outside 1 to 16 at the RUN rise", current.window);
          cannot_predict(current.why);
        end
        idle_known = 0;
      end else if (current != null) begin
        current.last_now = access_now & COARSE_MASK;
        current.fallen   = 1;
        foreach (recent_coarse[i]) begin
          if (coarse_diff(current.last_now, recent_coarse[i]) < EDGE_CLOCKS) begin
            add_to(current.dead, recent_key[i], -recent_amount[i]);
          end
        end
      end
    endfunction

    // The counts take FAN as it stands when brg_live sees each import single, so a change
    // during a measurement that counts randoms leaves the estimate words open.
    function void fan_written();
      if (current != null && current.randoms) begin
        current.exact = 0;
        current.why   = "FAN written while a measurement counts randoms";
        cannot_predict(current.why);
      end
    endfunction

    static function void add_to(ref longint counts[longint], input longint key, longint amount);
      if (counts.exists(key)) counts[key] += amount;
      else counts[key] = amount;
    endfunction

    // Dead amounts of one strobe, with now of its accept clock and RUN of that clock.
    // The decision sees RUN four clocks later, so the strobe accepted in the last four
    // clocks before RUN is seen clear reports nothing; whichever of it and the fall's
    // write the model meets first, its amount is taken out.
    function void strobe(int amount[NUM_BLOCKS], longint unsigned coarse, bit run);
      longint key;
      if (!run) return;
      run_strobe_total++;
      foreach (amount[b]) begin
        if (amount[b] == 0) continue;
        if (current != null && current.fallen &&
            coarse_diff(current.last_now, coarse) < EDGE_CLOCKS) continue;
        dead_total[b] += amount[b];
        if (current == null || coarse_diff(coarse, current.open_now) < 0) continue;
        key = ((current.open_now >> current.log2) +
               (coarse_diff(coarse, (current.open_now >> current.log2) << current.log2) >>> current.log2)) *
              NUM_BLOCKS + b;
        add_to(current.dead, key, amount[b]);
        recent_coarse.push_back(coarse);
        recent_key.push_back(key);
        recent_amount.push_back(amount[b]);
        if (recent_coarse.size() > 2 * NUM_BLOCKS * 2) begin
          void'(recent_coarse.pop_front());
          void'(recent_key.pop_front());
          void'(recent_amount.pop_front());
        end
      end
    endfunction

    static function bit [63:0] tag(int subtype, longint frame);
      bit [63:0] w;
      w = '0;
      w[63:62] = LM_TAG;
      w[61:58] = 4'(subtype);
      w[LT_FRAME_LSB+:LT_FRAME_W] = LT_FRAME_W'(frame);
      return w;
    endfunction

    static function bit [63:0] header_word(longint frame, bit open_flag, bit stop_flag, int log2,
                                           int window);
      bit [63:0] w;
      w = tag(TAG_FRAME, frame);
      w[LT_OPEN_BIT] = open_flag;
      w[LT_STOP_BIT] = stop_flag;
      w[LT_LOG2_LSB+:LT_LOG2_W]     = LT_LOG2_W'(log2);
      w[LT_WINDOW_LSB+:LT_WINDOW_W] = LT_WINDOW_W'(window - 1);
      w[COARSE_W-1:0] = COARSE_W'(frame << log2);
      return w;
    endfunction

    // R = 2 W N M / 2^log2 as a truncated 32-bit mantissa and its exponent
    static function void estimate(int window, int local_count, int import_count, int log2,
                                  output bit [RS_MANT_W-1:0] mantissa,
                                  output bit [RS_EXP_W-1:0] exponent);
      longint unsigned product;
      int top;
      product = 64'd2 * longint'(window) * longint'(local_count) * longint'(import_count);
      top = 63;
      while (top > 0 && !product[top]) top--;
      mantissa = (top >= 31) ? RS_MANT_W'(product >> (top - 31)) : RS_MANT_W'(product << (31 - top));
      exponent = RS_EXP_W'(top - 31 - log2);
    endfunction

    static function bit [63:0] estimate_word(longint frame, int block, int import_index, int remote,
                                             int local_count, int import_count, int window,
                                             int log2);
      bit [63:0] w;
      bit [RS_MANT_W-1:0] mantissa;
      bit [RS_EXP_W-1:0]  exponent;
      estimate(window, local_count, import_count, log2, mantissa, exponent);
      w = tag(TAG_RANDOMS, frame);
      w[RS_SATURATED_BIT]           = local_count == RS_COUNT_MAX || import_count == RS_COUNT_MAX;
      w[RS_BLOCK_LSB+:BLOCK_W]      = BLOCK_W'(block);
      w[RS_IMPORT_LSB+:IMPORT_W]    = IMPORT_W'(import_index);
      w[RS_REMOTE_LSB+:BLOCK_W]     = BLOCK_W'(remote);
      w[RS_EXP_LSB+:RS_EXP_W]       = exponent;
      w[RS_MANT_W-1:0]              = mantissa;
      return w;
    endfunction

    static function bit [63:0] randoms_trailer_word(longint frame, bit sat, int lost, int written);
      bit [63:0] w;
      w = tag(TAG_RANDOMS, frame);
      w[RS_END_BIT]                         = 1'b1;
      w[RS_SATURATED_BIT]                   = sat;
      w[RS_LOST_LSB+:RS_WORD_COUNT_W]       = RS_WORD_COUNT_W'(lost);
      w[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]    = RS_WORD_COUNT_W'(written);
      return w;
    endfunction

    // a single of an import that the randoms counts take: owned, and its sector in FAN
    function bit import_accepted(m_single_t s);
      int offset;
      offset = ((s.crystal >> 11) - cfg.sector_id) & 15;
      return s.owned && cfg.fan[offset];
    endfunction

    // Pairs of a counted local single and a counted import single less than W periods
    // apart, which R of the frame estimates
    static function longint close_pairs(m_frame_t fr);
      longint pairs;
      longint span;
      int lo;
      int hi;
      span  = longint'(fr.window) << FRAC_W;
      pairs = 0;
      lo    = 0;
      hi    = 0;
      foreach (fr.local_ts[i]) begin
        while (lo < fr.import_ts.size() && time_diff(fr.local_ts[i], fr.import_ts[lo]) >= span) lo++;
        if (hi < lo) hi = lo;
        while (hi < fr.import_ts.size() && time_diff(fr.import_ts[hi], fr.local_ts[i]) < span) hi++;
        pairs += hi - lo;
      end
      return pairs;
    endfunction

    static function bit [63:0] trailer_word(longint frame, bit sat, int lost, int written,
                                            longint unsigned span);
      bit [63:0] w;
      w = tag(TAG_FRAME, frame);
      w[LT_TRAILER_BIT]    = 1'b1;
      w[LT_SATURATED_BIT]  = sat;
      w[LT_LOST_LSB+:11]   = 11'(lost);
      w[LT_WRITTEN_LSB+:11] = 11'(written);
      w[LT_SPAN_W-1:0]     = LT_SPAN_W'(span);
      return w;
    endfunction

    // Frames of every measurement with their words, from the local singles of the
    // merged stream. A measurement still open at the end gives optional frames.
    function void finish(m_single_t stream[$], longint unsigned end_now);
      brg_live_measure all[$];
      all = measures;
      frames.delete();
      lt_drop   = 0;
      saturated = 0;
      if (current != null) all.push_back(current);
      foreach (all[m]) begin
        all[m].end_id = (m + 1 < all.size()) ? all[m+1].first_id : -1;
        predict(all[m], stream, end_now);
      end
    endfunction

    function void predict(brg_live_measure ms, m_single_t stream[$], longint unsigned end_now);
      longint first;
      longint last;
      longint unsigned base;
      longint open_at;
      longint last_at;
      longint end_at;
      int counts[longint][int];
      int local_counts[longint][int];
      int import_counts[longint][int];
      longint unsigned local_times[longint][$];
      longint unsigned import_times[longint][$];
      longint k;
      int local_index;
      int key;
      if (!ms.exact) return;

      // times as offsets from the first frame's start, so that a wrap of now is no edge
      first   = longint'(ms.open_now >> ms.log2);
      base    = (ms.open_now >> ms.log2) << ms.log2;
      open_at = coarse_diff(ms.open_now, base);
      last_at = coarse_diff(ms.fallen ? ms.last_now : end_now, base);
      end_at  = coarse_diff(end_now, base);
      last    = first + (last_at >>> ms.log2);

      // import singles of the run, where the measurement counts randoms
      foreach (stream[i]) begin
        if (stream[i].origin == 0 || !ms.randoms || stream[i].run_index != ms.rise_index) continue;
        if (!import_accepted(stream[i])) continue;
        k = first + (coarse_diff(stream[i].ts >> FRAC_W, base) >>> ms.log2);
        if (k < first) k = first;
        if (k > last) continue;
        key = (stream[i].origin - 1) * NUM_BLOCKS + ((stream[i].crystal >> 8) & (NUM_BLOCKS - 1));
        if (import_counts.exists(k) && import_counts[k].exists(key)) import_counts[k][key]++;
        else import_counts[k][key] = 1;
        import_times[k].push_back(stream[i].ts);
      end

      // local singles by the frame open at their arrival
      foreach (stream[i]) begin
        if (stream[i].origin != 0 || stream[i].trig_id < ms.first_id) continue;
        if (ms.end_id >= 0 && stream[i].trig_id >= ms.end_id) continue;
        if (ms.fallen && coarse_diff(stream[i].trig_coarse, ms.last_now) > 0) continue;
        k = first + (coarse_diff(stream[i].ts >> FRAC_W, base) >>> ms.log2);
        if (k < first) k = first;
        if (k > last) begin
          lt_drop++;
          continue;
        end
        local_index = stream[i].crystal & (LT_WORDS - 1);
        if (counts.exists(k) && counts[k].exists(local_index)) counts[k][local_index]++;
        else counts[k][local_index] = 1;
        if (!ms.randoms) continue;
        key = (stream[i].crystal >> 8) & (NUM_BLOCKS - 1);
        if (local_counts.exists(k) && local_counts[k].exists(key)) local_counts[k][key]++;
        else local_counts[k][key] = 1;
        local_times[k].push_back(stream[i].ts);
      end

      for (k = first; k <= last; k++) begin
        m_frame_t fr;
        longint lo;
        longint hi;
        bit sat;
        fr.frame     = k;
        fr.open_flag = (k == first);
        fr.stop_flag = ms.fallen && (k == last);
        // watermarks after the fall may pass the frame's end before the stream drains
        lo = (k - first) << ms.log2;
        hi = lo + (longint'(1) << ms.log2) - 1;
        fr.stop_open = fr.stop_flag && hi + 1 - last_at <= LIVE_WM_TAIL + longint'(cfg.wm_interval);
        fr.optional  = !ms.fallen && hi + 1 + 16 + 8192 > end_at;
        if (lo < open_at) lo = open_at;
        if (hi > last_at) hi = last_at;
        fr.span    = longint'(hi - lo + 1);
        fr.singles = 0;
        fr.randoms = ms.randoms;
        fr.window  = ms.window;
        fr.log2    = ms.log2;
        fr.words.push_back(header_word(k, fr.open_flag, fr.stop_flag, ms.log2, ms.window));
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          bit [63:0] w;
          fr.dead[b] = ms.dead.exists(k * NUM_BLOCKS + b) ? ms.dead[k * NUM_BLOCKS + b] : 0;
          w = tag(TAG_DEAD, k);
          w[LT_BLOCK_LSB+:3] = 3'(b);
          w[LT_DEAD_W-1:0]   = LT_DEAD_W'(fr.dead[b]);
          fr.words.push_back(w);
        end
        fr.pairs = 0;
        sat      = 0;
        for (int p = 0; p < LT_WORDS / 2; p++) begin
          int even;
          int odd;
          bit [63:0] w;
          even = (counts.exists(k) && counts[k].exists(2 * p)) ? counts[k][2 * p] : 0;
          odd  = (counts.exists(k) && counts[k].exists(2 * p + 1)) ? counts[k][2 * p + 1] : 0;
          if (even == 0 && odd == 0) continue;
          fr.singles += even + odd;
          if (even >= LIVE_COUNT_MAX) begin
            even = LIVE_COUNT_MAX;
            saturated++;
            sat = 1;
          end
          if (odd >= LIVE_COUNT_MAX) begin
            odd = LIVE_COUNT_MAX;
            saturated++;
            sat = 1;
          end
          w = tag(TAG_PAIR, k);
          w[LT_PAIR_LSB+:LT_PAIR_W] = LT_PAIR_W'(p);
          w[LT_ODD_LSB+:LT_COUNT_W] = LT_COUNT_W'(odd);
          w[LT_COUNT_W-1:0]         = LT_COUNT_W'(even);
          fr.words.push_back(w);
          fr.pairs++;
        end

        // estimate words and the randoms trailer
        fr.estimates = 0;
        fr.local_ts.delete();
        fr.import_ts.delete();
        if (ms.randoms) begin
          bit rs_sat;
          rs_sat = 0;
          for (int b = 0; b < NUM_BLOCKS; b++) begin
            fr.local_count[b] = (local_counts.exists(k) && local_counts[k].exists(b)) ?
                                local_counts[k][b] : 0;
            if (fr.local_count[b] >= RS_COUNT_MAX) begin
              fr.local_count[b] = RS_COUNT_MAX;
              rs_sat = 1;
            end
          end
          for (int j = 0; j < NUM_IMPORTS; j++) begin
            for (int r = 0; r < NUM_BLOCKS; r++) begin
              key = j * NUM_BLOCKS + r;
              fr.import_count[j][r] = (import_counts.exists(k) && import_counts[k].exists(key)) ?
                                      import_counts[k][key] : 0;
              if (fr.import_count[j][r] >= RS_COUNT_MAX) begin
                fr.import_count[j][r] = RS_COUNT_MAX;
                rs_sat = 1;
              end
            end
          end
          for (int b = 0; b < NUM_BLOCKS; b++) begin
            if (fr.local_count[b] == 0) continue;
            for (int j = 0; j < NUM_IMPORTS; j++) begin
              for (int r = 0; r < NUM_BLOCKS; r++) begin
                if (fr.import_count[j][r] == 0) continue;
                fr.words.push_back(estimate_word(k, b, j, r, fr.local_count[b],
                                                 fr.import_count[j][r], ms.window, ms.log2));
                fr.estimates++;
              end
            end
          end
          fr.words.push_back(randoms_trailer_word(k, rs_sat, 0, fr.estimates));
          if (local_times.exists(k)) fr.local_ts = local_times[k];
          if (import_times.exists(k)) fr.import_ts = import_times[k];
        end
        fr.words.push_back(trailer_word(k, sat, 0, fr.pairs, fr.span));
        frames.push_back(fr);
      end
    endfunction

    // LT_LOG2 of the measurement that gave frame e
    function int frames_log2(int e);
      return int'(frames[e].words[0][LT_LOG2_LSB+:LT_LOG2_W]);
    endfunction

    function bit every_run_measured();
      return rises > 0 && rises == measured_rises;
    endfunction

    // pair words and frames the prediction holds
    function int frame_count();
      int n;
      n = 0;
      foreach (frames[i]) if (!frames[i].optional) n++;
      return n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Whole chain
  // ---------------------------------------------------------------------------
  class brg_chain_model;
    brg_model_cfg    cfg;
    brg_ingest_model ingest;
    brg_pulse_model  pulse;
    brg_anger_model  anger;
    brg_tdc_model    tdc;
    brg_match_model  match;
    brg_coinc_model  prompt;
    brg_coinc_model  delayed;
    brg_live_model   live;
    m_single_t       live_stream[$];

    m_anger_t        anger_q[$];
    m_hit_t          hit_q[$];
    m_single_t       local_q[$];
    string           records[$];
    m_single_t       import_q[NUM_IMPORTS][$];
    longint unsigned import_last[NUM_IMPORTS];
    bit              import_seen[NUM_IMPORTS];
    int              import_singles;
    int              import_order;
    int              import_discard;
    int              flood[TBL_FLOOD_SIZE];
    int              spectra[TBL_SPECTRA_SIZE];
    int              kernel_events[4];

    // delayed path cleared while the test holds the merge output at a known time
    bit              delayed_cut_valid;
    longint unsigned delayed_cut;
    int              delay_flush;
    int              delayed_fifo_flush;
    int              delayed_entered;

    // scatter recovery at the sorter's release
    int              ics_recovered;
    int              ics_unpaired;
    m_single_t       partials_q[$];
    m_single_t       unpaired_q[$];
    longint unsigned band_ready[$];
    longint unsigned band_settled[$];

    // pair check values after each write of its registers, with the clock and the
    // time-base domain (a time load starts a new one) of the write
    m_check_t        checks[$];
    longint unsigned check_now[$];
    int              check_domain[$];
    int              domain;

    // Where the outcome depends on clock detail that the specification leaves to the
    // design, the reasons are kept and the sorter output is not predicted. Events whose
    // class (partial or energy reject) is open are counted in class_open.
    string           unknown[$];
    int              class_open;

    function new(brg_model_cfg cfg);
      this.cfg = cfg;
      ingest   = new(cfg);
      pulse    = new(cfg, ingest);
      anger    = new(cfg);
      tdc      = new(cfg);
      match    = new(cfg);
      prompt   = new(cfg, 0);
      delayed  = new(cfg, 1);
      live     = new(cfg);
      reset();
    endfunction

    function void reset();
      ingest.reset();
      pulse.reset();
      anger.reset();
      tdc.reset();
      match.reset();
      prompt.reset();
      delayed.reset();
      live.reset();
      live_stream.delete();
      anger_q.delete();
      hit_q.delete();
      local_q.delete();
      records.delete();
      foreach (import_q[i]) begin
        import_q[i].delete();
        import_seen[i] = 0;
      end
      import_singles = 0;
      import_order   = 0;
      import_discard = 0;
      delayed_cut_valid = 0;
      delay_flush        = 0;
      delayed_fifo_flush = 0;
      delayed_entered    = 0;
      ics_recovered      = 0;
      ics_unpaired       = 0;
      class_open         = 0;
      partials_q.delete();
      unpaired_q.delete();
      band_ready.delete();
      band_settled.delete();
      checks.delete();
      check_now.delete();
      check_domain.delete();
      domain = 0;
      unknown.delete();
      foreach (kernel_events[k]) kernel_events[k] = 0;
      clear_flood();
      clear_spectra();
    endfunction

    // ---- histograms -------------------------------------------------------------
    function void clear_flood();
      foreach (flood[a]) flood[a] = 0;
    endfunction

    function void clear_spectra();
      foreach (spectra[a]) spectra[a] = 0;
    endfunction

    function void count_histograms(m_anger_t an);
      int bin;
      if (an.status != EV_OK && an.status != EV_ENERGY) return;
      if (an.block == cfg.flood_block &&
          ((an.status == EV_OK && !an.partial) || !cfg.flood_window_only)) begin
        if (flood[an.iy * 64 + an.ix] < 65535) flood[an.iy * 64 + an.ix]++;
      end
      foreach (cfg.spec_enable[i]) begin
        if (cfg.spec_enable[i] && cfg.spec_crystal[i] == an.block * 256 + an.crystal &&
            cfg.spec_layer[i] == an.layer[0]) begin
          bin = an.energy >> cfg.spec_shift;
          if (bin > SPEC_BINS - 1) bin = SPEC_BINS - 1;
          if (spectra[i * SPEC_BINS + bin] < 65535) spectra[i * SPEC_BINS + bin]++;
          break;
        end
      end
    endfunction

    function void to_energy(m_event_t ev);
      m_anger_t an;
      an = anger.compute(ev);
      an.epoch = checks.size();
      count_histograms(an);
      anger_q.push_back(an);
      if ((an.status == EV_OK || an.status == EV_ENERGY) && an.energy >= cfg.ics_e_low &&
          an.energy < cfg.e_low) begin
        band_ready.push_back(ev.ready);
        band_settled.push_back((ev.ready + longint'(ev.settle)) & COARSE_MASK);
      end
    endfunction

    // ---- scatter recovery -------------------------------------------------------
    function void cannot_predict(string reason);
      foreach (unknown[i]) if (unknown[i] == reason) return;
      unknown.push_back(reason);
    endfunction

    // E_LOW, E_HIGH, ICS_WINDOW or ICS_ADJ written, or their reset values taken
    function void check_registers_written(longint unsigned now);
      checks.push_back(check_values(cfg));
      check_now.push_back(now);
      check_domain.push_back(domain);
    endfunction

    function void time_loaded();
      domain++;
    endfunction

    // Values the opener's release reads: those in force when it was classified, unless
    // a write falls between then and the release, which leaves the join open.
    function m_check_t check_for(m_single_t opener);
      longint unsigned due;
      if (opener.epoch == 0) return check_values(cfg);
      due = (((opener.ts + 4095) >> FRAC_W) + longint'(cfg.sort_latency)) & COARSE_MASK;
      for (int k = opener.epoch; k < checks.size(); k++) begin
        if (check_domain[k] != check_domain[opener.epoch - 1]) break;
        if (coarse_diff(check_now[k], due) <= ICS_RELEASE_SPREAD + 2) begin
          cannot_predict($sformatf("pair check register written at 0x%011h with the partial at 0x%014h in flight",
                                   check_now[k], opener.ts));
          break;
        end
      end
      return checks[opener.epoch - 1];
    endfunction

    function bit sorter_known();
      return unknown.size() == 0;
    endfunction

    // The block classifies an event after the model's ready time and before the
    // latest start the pulse model allows plus its service and pipelines. An event in
    // the partial band whose class may fall on either side of an ICS_EN write can take
    // either class.
    function void ics_enable_written(longint unsigned now);
      int in_flight;
      in_flight = 0;
      for (int i = band_ready.size() - 1; i >= 0; i--) begin
        if (coarse_diff(band_settled[i], now) < 0) begin
          band_ready.delete(i);
          band_settled.delete(i);
        end else if (coarse_diff(band_ready[i], now) <= 1) begin
          in_flight++;
        end
      end
      if (in_flight == 0) return;
      class_open += in_flight;
      cannot_predict($sformatf("ICS_EN written at 0x%011h with %0d events of the partial band in flight",
                               now, in_flight));
    endfunction

    // The opener is released one to three clocks after it is due, and the entry after
    // it is held by then when it reached the sorter before the opener was due. One that
    // came later, as a partner past the latency rule of 8.7.1 does, is no candidate.
    function bit candidate_held(m_single_t opener, m_single_t candidate);
      longint unsigned due;
      due = (((opener.ts + 4095) >> FRAC_W) + longint'(cfg.sort_latency)) & COARSE_MASK;
      if (coarse_diff(candidate.arrive_hi, due) <= 0) return 1;
      if (coarse_diff(candidate.arrive_lo, due) > ICS_RELEASE_SPREAD) return 0;
      cannot_predict($sformatf("entry at 0x%014h reaches the sorter about the release of the partial at 0x%014h",
                               candidate.ts, opener.ts));
      return 1;
    endfunction

    // Partials leave the sorter in time order, each deciding with the entry after it:
    // joined into one recovered single at the opener's time, or dropped as unpaired.
    // This holds while every partner reaches the sorter before its opener is due.
    function void join_partials();
      m_single_t out[$];
      int i;
      i = 0;
      while (i < local_q.size()) begin
        if (!local_q[i].partial) begin
          out.push_back(local_q[i]);
          i++;
          continue;
        end
        partials_q.push_back(local_q[i]);
        if (check_for(local_q[i]).ics_window < 1 || check_for(local_q[i]).ics_window > 4) begin
          cannot_predict($sformatf("ICS_WINDOW %0d outside 1 to 4", check_for(local_q[i]).ics_window));
        end
        if (i + 1 < local_q.size() && candidate_held(local_q[i], local_q[i+1]) &&
            ics_joinable(check_for(local_q[i]), local_q[i], local_q[i+1])) begin
          partials_q.push_back(local_q[i+1]);
          out.push_back(ics_join(local_q[i], local_q[i+1]));
          ics_recovered++;
          i += 2;
        end else begin
          unpaired_q.push_back(local_q[i]);
          ics_unpaired++;
          i++;
        end
      end
      local_q = out;
    endfunction

    // stimulus as the block accepts it
    function void strobe(int raw[NUM_LANES], longint unsigned coarse, bit run);
      ingest.strobe(raw, coarse, run);
      live.strobe(ingest.dead_amount, coarse, run);
      while (ingest.out_q.size() > 0) pulse.push(ingest.out_q.pop_front());
      pulse.step(coarse);
      while (pulse.out_q.size() > 0) to_energy(pulse.out_q.pop_front());
    endfunction

    function void hit(bit [31:0] word, longint unsigned now, bit run);
      if (!run) begin
        tdc.discards++;
        return;
      end
      tdc.hits++;
      tdc.cd_count(word);
      hit_q.push_back(tdc.extend(word, now));
    endfunction

    function void import_beat(int i, bit [LINK_W-1:0] data, bit run);
      m_single_t s;
      bit [1:0] kind;
      longint unsigned t;
      if (!run) begin
        import_discard++;
        import_seen[i] = 0;
        return;
      end
      kind = data[LINK_TYPE_LSB+:2];
      t    = longint'(data[TIME_W-1:0]);
      if (kind == LINK_SINGLE) import_singles++;
      if (kind != LINK_SINGLE && kind != LINK_WATERMARK) begin
        import_order++;
        return;
      end
      if (import_seen[i] && time_diff(t, import_last[i]) < 0) begin
        import_order++;
        return;
      end
      import_seen[i] = 1;
      import_last[i] = t;
      if (kind != LINK_SINGLE) return;
      s.ts      = t;
      s.crystal = int'(data[LINK_CRYSTAL_LSB+:CRYSTAL_W]);
      s.energy  = int'(data[LINK_ENERGY_LSB+:ENERGY_W]);
      s.layer   = data[LINK_LAYER_BIT];
      s.origin  = i + 1;
      s.owned   = cfg.import_owned[i];
      s.run_index = live.rises;
      s.trig_id = -1;
      s.trig_coarse = t >> FRAC_W;
      import_q[i].push_back(s);
    endfunction

    // a beat taken with RUN set and still held on its import when RUN clears
    function void import_drained(int i, bit [LINK_W-1:0] data);
      if (data[LINK_TYPE_LSB+:2] == LINK_SINGLE) import_singles++;
      import_discard++;
      import_seen[i] = 0;
    endfunction

    // a beat the test has placed behind the merge output time of a stale import
    function void import_late(int i, bit [LINK_W-1:0] data, bit run);
      if (!run) begin
        import_discard++;
        return;
      end
      if (data[LINK_TYPE_LSB+:2] == LINK_SINGLE) import_singles++;
      import_order++;
    endfunction

    // events meet the hits that arrived before they were ready
    function void join_all(longint unsigned end_now);
      pulse.flush(end_now);
      while (pulse.out_q.size() > 0) to_energy(pulse.out_q.pop_front());
      join_ready();
      while (hit_q.size() > 0) match.push_hit(hit_q.pop_front());
      match.flush();
    endfunction

    // the events computed so far, which a test can join in mid-run
    function void join_ready();
      m_single_t single;
      foreach (anger_q[i]) begin
        kernel_events[cfg.kernel_type(cfg.block_kernel[anger_q[i].block])]++;
        while (hit_q.size() > 0 &&
               coarse_diff(anger_q[i].event_rec.ready, hit_q[0].accept_now) >= 0) begin
          match.push_hit(hit_q.pop_front());
        end
        if (match.join_event(anger_q[i], single)) begin
          local_q.push_back(single);
          records.push_back(vector_line(anger_q[i], single, match.last_hit));
        end
      end
      anger_q.delete();
    endfunction

    // one local single with what the double-precision model needs
    function string vector_line(m_anger_t an, m_single_t s, m_hit_t h);
      string line;
      int slot;
      int m;
      int index;
      m_trig_t trig;
      trig  = an.event_rec.trig;
      slot  = cfg.block_kernel[an.block];
      m     = cfg.kernel_len(slot);
      index = cfg.layered_index(an.layer, an.block, an.crystal);
      line = $sformatf("single %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                       s.trig_id, an.block, an.ix, an.iy, an.crystal, an.sum, an.energy,
                       cfg.gain[index], s.ts, h.coarse, h.code, sext(cfg.skew[index], 16), m,
                       cfg.kernel_shift(slot), cfg.sumh[slot], int'(an.status == EV_OK), an.layer);
      for (int c = 0; c < NUM_CHANNELS; c++) line = {line, $sformatf(" %0d", trig.baseline[c])};
      for (int c = 0; c < NUM_CHANNELS; c++) line = {line, $sformatf(" %0d", an.event_rec.lane[c])};
      for (int k = 0; k < m; k++) line = {line, $sformatf(" %0d", cfg.tap(slot, k))};
      line = {line, an.event_rec.window};
      line = {line, $sformatf(" %0d %0d %0d", int'(cfg.walk_enable), cfg.walk_base(an.block),
                              cfg.walk_shift(an.block))};
      for (int k = 0; k < WALK_SEGS; k++) begin
        line = {line, $sformatf(" %0d %0d", cfg.walk_start(an.block, k), cfg.walk_rise(an.block, k))};
      end
      line = {line, $sformatf(" %0d %0d %0d", an.walk_sum, h.frac, match.last_walk)};
      return line;
    endfunction

    // sorter order: time, then arrival
    static function void sort_stable(ref m_single_t q[$]);
      m_single_t key;
      int j;
      for (int i = 1; i < q.size(); i++) begin
        key = q[i];
        j   = i - 1;
        while (j >= 0 && time_diff(q[j].ts, key.ts) > 0) begin
          q[j+1] = q[j];
          j--;
        end
        q[j+1] = key;
      end
    endfunction

    // merge order: time, then input index
    function void merged(output m_single_t q[$], input bit shift_local);
      m_single_t all[$];
      m_single_t s;
      all = local_q;
      if (shift_local) begin
        foreach (all[i]) all[i].ts = (all[i].ts + (longint'(cfg.delay_offset) << FRAC_W)) & TIME_MASK;
      end
      foreach (import_q[i]) begin
        if (cfg.import_enable[i]) begin
          foreach (import_q[i][k]) all.push_back(import_q[i][k]);
        end
      end
      // origin ties: stable sort over an origin-ordered list
      q.delete();
      for (int o = 0; o <= NUM_IMPORTS; o++) begin
        foreach (all[i]) if (all[i].origin == o) q.push_back(all[i]);
      end
      sort_by_time_origin(q);
    endfunction

    static function void sort_by_time_origin(ref m_single_t q[$]);
      m_single_t key;
      int j;
      for (int i = 1; i < q.size(); i++) begin
        key = q[i];
        j   = i - 1;
        while (j >= 0 && (time_diff(q[j].ts, key.ts) > 0 ||
                          (q[j].ts == key.ts && q[j].origin > key.origin))) begin
          q[j+1] = q[j];
          j--;
        end
        q[j+1] = key;
      end
    endfunction

    // full prediction once the stimulus has ended
    function void finish(longint unsigned end_now);
      m_single_t stream[$];
      join_all(end_now);
      sort_stable(local_q);
      join_partials();
      merged(stream, 0);
      live_stream = stream;
      live.finish(stream, end_now);
      foreach (stream[i]) prompt.accept(stream[i]);
      prompt.close_group();
      if (cfg.delayed_enable) begin
        merged(stream, 1);
        foreach (stream[i]) delayed.accept(stream[i]);
        delayed.close_group();
      end else if (delayed_cut_valid) begin
        finish_delayed_cut();
      end
    endfunction

    // DELAYED_EN cleared while the merge output stood at delayed_cut: singles at or below
    // it had entered the delayed path, the delayed comparator had taken those whose
    // delayed time is at or below it, and the rest of them are flushed
    function void finish_delayed_cut();
      m_single_t stream[$];
      longint unsigned shifted;
      merged(stream, 1);
      foreach (stream[i]) begin
        if (time_diff(stream[i].ts, delayed_cut) <= 0) delayed.accept(stream[i]);
      end
      if (delayed.group.size() > 0 &&
          time_diff(delayed_cut, delayed.t_open) >= longint'(cfg.window) * 4096) begin
        delayed.close_group();
      end
      delay_flush = delayed.group.size();
      delayed.group.delete();

      // local singles still waiting in the delay FIFO
      foreach (local_q[i]) begin
        shifted = (local_q[i].ts + (longint'(cfg.delay_offset) << FRAC_W)) & TIME_MASK;
        if (time_diff(local_q[i].ts, delayed_cut) <= 0) begin
          delayed_entered++;
          if (time_diff(shifted, delayed_cut) > 0) delayed_fifo_flush++;
        end
      end
      foreach (import_q[k]) begin
        if (!cfg.import_enable[k]) continue;
        foreach (import_q[k][i]) begin
          if (time_diff(import_q[k][i].ts, delayed_cut) <= 0) delayed_entered++;
        end
      end
      delay_flush += delayed_fifo_flush;
    endfunction
  endclass

endpackage

