// =============================================================================
// brg_tb_env_pkg.sv : environment, scoreboard and tests of the top testbench
// =============================================================================

package brg_tb_env_pkg;

  import brg_pkg::*;
  import brg_reg_pkg::*;
  import brg_model_pkg::*;
  import brg_tb_pkg::*;

  localparam int KERNEL_SLOT   = 3;
  localparam int KERNEL_TAPS   = 32;
  localparam int KERNEL_OFFSET = 28;
  localparam int KERNEL_SHIFT  = 8;
  localparam int DRAIN_CLOCKS  = 8000;

  // S range of the fitted walk curves, with margins for noise and peak picking
  localparam real WALK_KEV_HIGH   = 600.0;
  localparam real WALK_RANGE_LOW  = 0.9;
  localparam real WALK_RANGE_HIGH = 1.1;

  // STATUS after reset, while brg_live clears its RAM and from then on
  localparam int          CLEARING_CLOCKS    = 2048;
  localparam int          CLEARING_BOUND     = 4096;
  localparam bit [31:0]   STATUS_CLEARING    = 32'h07FF_0000;
  localparam bit [31:0]   STATUS_AFTER_RESET = 32'h0FFF_0001;

  // a sweep starts 16 periods past its frame, and all 1,024 pair words take about 4,100
  // clocks when list mode keeps up
  localparam longint      LIVE_SWEEP_START   = 16;
  localparam longint      LIVE_SWEEP_CLOCKS  = 12000;

  // live-time words of one frame as seen, and the summary a test prints
  typedef struct {
    int        frame_bits;
    bit        has_header;
    bit        has_trailer;
    bit [63:0] header;
    bit [63:0] trailer;
    bit [63:0] words[$];
    longint    dead[NUM_BLOCKS];
    int        dead_words;
    int        pairs;
    longint    singles;
    bit        has_randoms_trailer;
    bit [63:0] randoms_trailer;
    int        estimates;
    real       randoms_sum;
  } lt_seen_t;

  typedef struct {
    int        frame_bits;
    longint    start;
    int        log2;
    bit        open_flag;
    bit        stop_flag;
    bit        complete;
    longint    span;
    longint    singles;
    longint    dead[NUM_BLOCKS];
    real       dead_fraction[NUM_BLOCKS];
    int        triggers[NUM_BLOCKS];
    real       poisson_keep[NUM_BLOCKS];
    real       poisson_reject[NUM_BLOCKS];
  } lt_frame_summary_t;

  // cases of the compressed stream that the coverage counts
  typedef enum int {
    PACK_COVER_TOF_SHORT,
    PACK_COVER_TOF_LONG,
    PACK_COVER_ENERGY_SHORT,
    PACK_COVER_ENERGY_LONG,
    PACK_COVER_ENERGY_DROP,
    PACK_COVER_LAYER,
    PACK_COVER_DELAYED,
    PACK_COVER_SPLIT,
    PACK_COVER_TWO_WORDS,
    PACK_COVER_WORD_END,
    PACK_COVER_FLUSH_TAG,
    PACK_COVER_FLUSH_TIMEOUT,
    PACK_COVER_FLUSH_RISE,
    PACK_COVER_FLUSH_DRAIN,
    PACK_COVER_FORMAT_PLAIN,
    PACK_COVER_FORMAT_PACKED
  } pack_cover_e;

  // cases of the time-walk correction that the coverage counts
  localparam int WALK_COVER_BELOW        = 0;
  localparam int WALK_COVER_PAST         = 1;
  localparam int WALK_COVER_F_MAX        = 2;
  localparam int WALK_COVER_NEGATIVE_D   = 3;
  localparam int WALK_COVER_PARTIAL      = 4;
  localparam int WALK_COVER_OFF          = 5;
  localparam int WALK_COVER_KERNEL_SHIFT = 6;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  class brg_env;
    vif_t              vif;
    brg_knobs          knobs;
    brg_model_cfg      mcfg;
    brg_chain_model    model;
    brg_scanner        scanner;
    brg_apb_agent      apb;
    brg_adc_agent      adc;
    brg_tdc_agent      tdc;
    brg_import_agent   imp[NUM_IMPORTS];
    brg_lm_monitor     lm;
    brg_export_monitor exp;
    int                errors;
    bit                traffic_on;
    longint unsigned   traffic_now;
    bit                check_export;
    bit                allow_losses;
    bit                lm_drops;
    int                expect_import_stale;
    bit [31:0]         ctrl_extra;
    longint unsigned   run_start;
    longint unsigned   run_start_now;
    longint unsigned   run_cycles;
    bit [31:0]         counters[NUM_CNT];
    string             vector_file;
    int                pileups_covered;
    longint unsigned   reset_cycle;
    longint            clearing_clocks;

    // list-mode format from each RUN rise and reset, by clock
    longint unsigned   format_cycles[$];
    bit                format_values[$];

    // settings latched at each RUN rise, and RUN as written, by clock
    longint unsigned   rise_cycles[$];
    pack_settings_t    rise_settings[$];

    // Set by a test whose RUN rises can wait together for the packer. Such rises share
    // one format word with the settings of the last of them.
    bit                rises_grouped;
    longint unsigned   run_write_cycles[$];
    bit                run_write_values[$];

    // plain-equivalent view of the list-mode stream, with the settings that the
    // environment expects for each word and the clock the word left the port
    brg_pack_decoder   decoder;
    pack_plain_t       plain[$];
    pack_settings_t    plain_expect[$];
    longint unsigned   plain_nows[$];
    longint unsigned   plain_cycles[$];
    pack_settings_t    word_expect[$];
    int                word_rise[$];
    int                decoded_size;
    longint unsigned   decoded_last_cycle;
    int                format_words_seen;
    int                padded_flushes[4];

    // S range of a block's fitted curve set by a test; 0 takes the kernel's range
    real               walk_low[NUM_BLOCKS];
    real               walk_high[NUM_BLOCKS];

    // ---- cover points ---------------------------------------------------------
    covergroup cg_energy_edge with function sample(int edge_kind);
      cp_edge : coverpoint edge_kind {bins low = {1}; bins high = {2};}
    endgroup

    covergroup cg_pileup with function sample(bit reject_both);
      cp_policy : coverpoint reject_both {bins keep_first = {0}; bins reject_both = {1};}
    endgroup

    covergroup cg_kernel with function sample(int kind);
      cp_kernel : coverpoint kind {
        bins general = {KERNEL_GENERAL};
        bins symmetric = {KERNEL_SYMMETRIC};
        bins antisymmetric = {KERNEL_ANTISYMMETRIC};
      }
    endgroup

    covergroup cg_window_wrap with function sample(int wrap_kind);
      cp_wrap : coverpoint wrap_kind {bins hit_coarse = {1}; bins time_base = {2};}
    endgroup

    covergroup cg_lm_drop with function sample(int kind);
      cp_drop : coverpoint kind {bins prompt = {0}; bins delayed = {1}; bins tag = {2}; bins snapshot = {3};}
    endgroup

    covergroup cg_run_edge with function sample(int kind);
      cp_beat : coverpoint kind {
        bins previous_edge = {0};
        bins write_edge = {1};
        bins next_edge = {2};
        bins drained = {3};
      }
    endgroup

    covergroup cg_delayed_flush with function sample(int place);
      cp_place : coverpoint place {
        bins delay_fifo = {0};
        bins open_group = {1};
        bins ahead_of_comparator = {2};
      }
    endgroup

    covergroup cg_hist_word with function sample(int half);
      cp_saturated : coverpoint half {bins low = {0}; bins high = {1};}
    endgroup

    covergroup cg_pack with function sample(pack_cover_e kind);
      cp_case : coverpoint kind {
        bins tof_short      = {PACK_COVER_TOF_SHORT};
        bins tof_long       = {PACK_COVER_TOF_LONG};
        bins energy_short   = {PACK_COVER_ENERGY_SHORT};
        bins energy_long    = {PACK_COVER_ENERGY_LONG};
        bins energy_drop    = {PACK_COVER_ENERGY_DROP};
        bins layer_record   = {PACK_COVER_LAYER};
        bins delayed_record = {PACK_COVER_DELAYED};
        bins split          = {PACK_COVER_SPLIT};
        bins two_words      = {PACK_COVER_TWO_WORDS};
        bins word_end       = {PACK_COVER_WORD_END};
        bins flush_tag      = {PACK_COVER_FLUSH_TAG};
        bins flush_timeout  = {PACK_COVER_FLUSH_TIMEOUT};
        bins flush_rise     = {PACK_COVER_FLUSH_RISE};
        bins flush_drain    = {PACK_COVER_FLUSH_DRAIN};
        bins format_plain   = {PACK_COVER_FORMAT_PLAIN};
        bins format_packed  = {PACK_COVER_FORMAT_PACKED};
      }
    endgroup

    // cases of the time-walk correction among the model's singles
    covergroup cg_walk with function sample(int kind);
      cp_case : coverpoint kind {
        bins below        = {WALK_COVER_BELOW};
        bins past         = {WALK_COVER_PAST};
        bins f_max        = {WALK_COVER_F_MAX};
        bins negative_d   = {WALK_COVER_NEGATIVE_D};
        bins partial      = {WALK_COVER_PARTIAL};
        bins off          = {WALK_COVER_OFF};
        bins kernel_shift = {WALK_COVER_KERNEL_SHIFT};
      }
    endgroup

    function new(vif_t vif, brg_knobs knobs);
      this.vif     = vif;
      this.knobs   = knobs;
      mcfg         = new();
      model        = new(mcfg);
      scanner      = new(knobs);
      scanner.cfg  = mcfg;
      apb          = new(vif);
      adc          = new(vif, scanner, model);
      tdc          = new(vif, scanner, model);
      lm           = new(vif);
      exp          = new(vif);
      check_export = 1;
      foreach (imp[i]) imp[i] = new(vif, scanner, model, i);
      cg_energy_edge = new();
      cg_pileup      = new();
      cg_kernel      = new();
      cg_window_wrap = new();
      cg_lm_drop     = new();
      cg_run_edge      = new();
      cg_delayed_flush = new();
      cg_hist_word     = new();
      cg_pack          = new();
      cg_walk          = new();
      decoded_size     = -1;
    endfunction

    // pile-ups since the last call, under the policy that was set
    function void cover_pileups();
      if (model.pulse.pileups > pileups_covered) cg_pileup.sample(mcfg.reject_both);
      pileups_covered = model.pulse.pileups;
    endfunction

    function void cover_counters();
      if (counters[CNT_LM_DROP_PROMPT] > 0) cg_lm_drop.sample(0);
      if (counters[CNT_LM_DROP_DELAYED] > 0) cg_lm_drop.sample(1);
      if (counters[CNT_LM_DROP_TAG] > 0) cg_lm_drop.sample(2);
      if (counters[CNT_LM_DROP_SNAPSHOT] > 0) cg_lm_drop.sample(3);
    endfunction

    // predicted singles on the energy edges, kernels used, pairs across a coarse wrap
    function void cover_prediction();
      longint unsigned coarse_a;
      longint unsigned coarse_b;
      foreach (model.local_q[i]) begin
        if (model.local_q[i].energy == mcfg.e_low) cg_energy_edge.sample(1);
        if (model.local_q[i].energy == mcfg.e_high) cg_energy_edge.sample(2);
      end
      foreach (model.kernel_events[k]) if (model.kernel_events[k] > 0) cg_kernel.sample(k);
      cover_walk();
      foreach (model.prompt.pairs[p]) begin
        coarse_a = model.prompt.pairs[p].ts_a >> FRAC_W;
        coarse_b = model.prompt.pairs[p].ts_b >> FRAC_W;
        if ((coarse_a >> HIT_COARSE_W) != (coarse_b >> HIT_COARSE_W)) cg_window_wrap.sample(1);
        if (coarse_diff(coarse_a, coarse_b) != longint'(coarse_a) - longint'(coarse_b)) begin
          cg_window_wrap.sample(2);
        end
      end
    endfunction

    function void cover_walk();
      if (model.match.walk_cases.exists("below")) cg_walk.sample(WALK_COVER_BELOW);
      if (model.match.walk_cases.exists("past")) cg_walk.sample(WALK_COVER_PAST);
      if (model.match.walk_cases.exists("f_max")) cg_walk.sample(WALK_COVER_F_MAX);
      if (model.match.walk_cases.exists("negative_d")) cg_walk.sample(WALK_COVER_NEGATIVE_D);
      if (model.match.walk_cases.exists("partial")) cg_walk.sample(WALK_COVER_PARTIAL);
      if (model.match.walk_cases.exists("off") && knobs.walk_render) cg_walk.sample(WALK_COVER_OFF);
      foreach (model.match.walk_blocks[i]) begin
        if (mcfg.kernel_shift(mcfg.block_kernel[model.match.walk_blocks[i]]) != KERNEL_SHIFT) begin
          cg_walk.sample(WALK_COVER_KERNEL_SHIFT);
          break;
        end
      end
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s", msg);
    endfunction

    // ---- start-up -------------------------------------------------------------
    task start();
      vif.adc_strobe   <= 1'b0;
      vif.adc_data     <= '0;
      vif.tdc_valid    <= 1'b0;
      vif.tdc_word     <= '0;
      vif.gate_in      <= 1'b0;
      vif.time_sync    <= 1'b0;
      vif.test_cg_en   <= 1'b0;
      vif.s_imp_tvalid <= '0;
      vif.s_imp_tdata  <= '0;
      apb.idle_bus();
      lm.ready_percent  = int'(knobs.lm_ready_percent);
      exp.ready_percent = int'(knobs.exp_ready_percent);
      fork
        adc.run();
        tdc.run();
        lm.run();
        exp.run();
        traffic();
      join_none
      foreach (imp[i]) begin
        automatic int k = i;
        fork
          imp[k].run();
        join_none
      end
    endtask

    // reset with random input activity when the knob asks for it
    task reset(int cycles = 8);
      vif.rst_n <= 1'b0;
      repeat (cycles) begin
        @(posedge vif.clk);
        if (knobs.random_init) begin
          vif.psel         <= 1'($urandom);
          vif.penable      <= 1'($urandom);
          vif.paddr        <= 16'($urandom);
          vif.tdc_valid    <= 1'($urandom);
          vif.tdc_word     <= $urandom;
          vif.gate_in      <= 1'($urandom);
        end
      end
      apb.idle_bus();
      vif.tdc_valid <= 1'b0;
      vif.gate_in   <= 1'b0;
      traffic_on     = 0;
      model.reset();
      mcfg.reset_registers();
      model.check_registers_written(0);
      format_cycles.push_back(vif.cycle);
      format_values.push_back(1'b0);
      @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      vif.now_offset = -longint'(vif.cycle) - 1;
      reset_cycle = vif.cycle;
      wait_clearing_pass();
    endtask

    // Tables and the time base refuse access until brg_live has cleared its RAM, so
    // bring-up polls STATUS until IDLE sets and checks the two values it may read.
    task wait_clearing_pass(int bound = CLEARING_BOUND);
      bit [31:0] status;
      longint    clocks;
      do begin
        apb.read(REG_STATUS, status);
        clocks = longint'(vif.cycle - reset_cycle);
        if (status[STATUS_IDLE]) break;
        if (status != STATUS_CLEARING) begin
          fail($sformatf("STATUS 0x%08h %0d clocks after reset, expected 0x%08h during the clearing pass",
                         status, clocks, STATUS_CLEARING));
        end
      end while (clocks < bound);
      clearing_clocks = clocks;
      if (!status[STATUS_IDLE]) begin
        fail($sformatf("STATUS.IDLE not set within %0d clocks of reset, STATUS 0x%08h", bound, status));
      end else if (status != STATUS_AFTER_RESET) begin
        fail($sformatf("STATUS 0x%08h after the clearing pass, expected 0x%08h", status,
                       STATUS_AFTER_RESET));
      end else if (clocks < CLEARING_CLOCKS) begin
        fail($sformatf("STATUS.IDLE set %0d clocks after reset, before the %0d-clock clearing pass",
                       clocks, CLEARING_CLOCKS));
      end
      if (status[STATUS_IDLE]) model.live.idle_seen();
    endtask

    // TIME_NOW_L returns now of the setup or the access clock of its read
    task check_time();
      bit [31:0] low;
      bit [31:0] high;
      longint unsigned seen;
      longint unsigned at;
      apb.read(REG_TIME_NOW_L, low);
      at = apb.last_now;
      apb.read(REG_TIME_NOW_H, high);
      seen = {high[11:0], low};
      if (coarse_diff(at, seen) < 0 || coarse_diff(at, seen) > 1) begin
        fail($sformatf("TIME_NOW reads 0x%011h in a transfer ending at 0x%011h", seen, at));
      end
    endtask

    // a load shows the preset two clocks after the access phase just ended
    function void time_loaded(longint unsigned preset);
      vif.now_offset = longint'(preset) - longint'(vif.cycle) - 2;
      model.time_loaded();
      foreach (model.import_seen[i]) model.import_seen[i] = 0;
    endfunction

    // ---- register writes mirrored into the model ------------------------------
    task reg_write(reg_addr_t addr, bit [31:0] data, bit expect_err = 0);
      apb.write(addr, data, expect_err);
      if (expect_err) return;
      recovery_write_check(addr);
      case (addr)
        REG_CTRL: begin
          bit was_running;
          was_running = mcfg.run;
          if (data[CTRL_RUN] && !mcfg.run) begin
            format_cycles.push_back(vif.cycle);
            format_values.push_back(data[CTRL_LM_DOI]);
            rise_cycles.push_back(vif.cycle);
            rise_settings.push_back(settings_written(data));
          end
          if (data[CTRL_RUN] != mcfg.run) begin
            run_write_cycles.push_back(vif.cycle);
            run_write_values.push_back(data[CTRL_RUN]);
          end
          if (data[CTRL_ICS_EN] != mcfg.ics_enable) model.ics_enable_written(apb.last_now);
          mcfg.take_ctrl(data);
          if (data[CTRL_RUN] != was_running) begin
            model.live.run_written(data[CTRL_RUN], apb.last_now, model.ingest.next_id);
          end
        end
        REG_LT_LOG2:       mcfg.lt_log2       = int'(data[LT_LOG2_W-1:0]);
        REG_LM_TOF_SHIFT:  mcfg.lm_tof_shift  = int'(data[PACK_TOF_SHIFT_W-1:0]);
        REG_LM_TOF_SHORT:  mcfg.lm_tof_short  = int'(data[PACK_TOF_SHORT_W-1:0]);
        REG_LM_E_DROP:     mcfg.lm_e_drop     = data[0];
        REG_LM_E_SHORT:    mcfg.lm_e_short    = int'(data[PACK_E_SHORT_W-1:0]);
        REG_LM_E_BASE:     mcfg.lm_e_base     = int'(data[PACK_E_BASE_W-1:0]);
        REG_LM_FLUSH:      mcfg.lm_flush      = int'(data[PACK_FLUSH_W-1:0]);
        REG_WALK_CTRL:     mcfg.walk_enable   = data[WALK_CTRL_EN];
        REG_ICS_E_LOW:     mcfg.ics_e_low     = int'(data[15:0]);
        REG_ICS_WINDOW:    mcfg.ics_window    = int'(data[ICS_WINDOW_W-1:0]);
        REG_ICS_ADJ:       mcfg.ics_adj[31:0]  = data;
        REG_ICS_ADJ + 4:   mcfg.ics_adj[63:32] = data;
        REG_SECTOR_ID:     mcfg.sector_id     = int'(data[3:0]);
        REG_BASELINE_HOLD: mcfg.baseline_hold = int'(data[7:0]);
        REG_PILEUP_STEP:   mcfg.pileup_step   = int'(data[15:0]);
        REG_PILEUP_LEN:    mcfg.pileup_len    = int'(data[7:0]);
        REG_FREEZE_MAX:    mcfg.freeze_max    = int'(data[15:0]);
        REG_BLOCK_KERNEL: begin
          foreach (mcfg.block_kernel[b]) mcfg.block_kernel[b] = int'(data[4*b+:4]);
        end
        REG_E_LOW:         mcfg.e_low         = int'(data[15:0]);
        REG_E_HIGH:        mcfg.e_high        = int'(data[15:0]);
        REG_MATCH_OFFSET:  mcfg.match_offset  = sext(int'(data[15:0]), 16);
        REG_MATCH_TOL:     mcfg.match_tol     = int'(data[7:0]);
        REG_HIT_TIMEOUT:   mcfg.hit_timeout   = int'(data[15:0]);
        REG_SORT_LATENCY:  mcfg.sort_latency  = int'(data[15:0]);
        REG_WM_INTERVAL:   mcfg.wm_interval   = int'(data[15:0]);
        REG_STALE_LIMIT:   mcfg.stale_limit   = int'(data[15:0]);
        REG_WINDOW:        mcfg.window        = int'(data[4:0]);
        REG_FAN: begin
          if (int'(data[15:0]) != mcfg.fan) model.live.fan_written();
          mcfg.fan = int'(data[15:0]);
        end
        REG_DELAY_OFFSET:  mcfg.delay_offset  = int'(data[9:0]);
        REG_LM_ESHIFT:     mcfg.lm_eshift     = int'(data[3:0]);
        REG_FLOOD_BLOCK:   mcfg.flood_block   = int'(data[2:0]);
        REG_SPEC_SHIFT:    mcfg.spec_shift    = int'(data[3:0]);
        REG_CD_BLOCK:      mcfg.cd_block      = int'(data[2:0]);
        REG_CD_LOG2:       mcfg.cd_log2       = int'(data[4:0]);
        default: begin
          if (addr >= REG_TRIG_THRESH && addr < REG_TRIG_THRESH + 32) begin
            mcfg.trig_thresh[(addr - REG_TRIG_THRESH) / 4] = int'(data[15:0]);
          end
          if (addr >= REG_REARM_THRESH && addr < REG_REARM_THRESH + 32) begin
            mcfg.rearm_thresh[(addr - REG_REARM_THRESH) / 4] = int'(data[15:0]);
          end
          if (addr >= REG_SPEC_SEL && addr < REG_SPEC_SEL + 4 * SPEC_SELECTS) begin
            mcfg.spec_enable[(addr - REG_SPEC_SEL) / 4]  = data[SPEC_SEL_EN];
            mcfg.spec_crystal[(addr - REG_SPEC_SEL) / 4] = int'(data[10:0]);
            mcfg.spec_layer[(addr - REG_SPEC_SEL) / 4]   = data[SPEC_SEL_LAYER];
          end
          if (addr >= REG_IMPORT_CFG && addr < REG_IMPORT_CFG + 32) begin
            mcfg.import_enable[(addr - REG_IMPORT_CFG) / 4] = data[IMPORT_EN];
            mcfg.import_owned[(addr - REG_IMPORT_CFG) / 4]  = data[IMPORT_OWNED];
            mcfg.import_sector[(addr - REG_IMPORT_CFG) / 4] = int'(data[IMPORT_SECTOR_LSB+:4]);
          end
        end
      endcase
      if (addr inside {REG_E_LOW, REG_E_HIGH, REG_ICS_WINDOW, REG_ICS_ADJ, REG_ICS_ADJ + 4}) begin
        model.check_registers_written(apb.last_now);
      end
    endtask

    // The pair check reads these registers when it reloads, so a write while RUN is set
    // with partials about leaves the joins open.
    function void recovery_write_check(reg_addr_t addr);
      if (!mcfg.run || (model.match.partials == 0 && !mcfg.ics_enable)) return;
      if (addr inside {REG_E_LOW, REG_E_HIGH, REG_ICS_E_LOW, REG_ICS_WINDOW, REG_ICS_ADJ,
                       REG_ICS_ADJ + 4}) begin
        model.cannot_predict($sformatf("register 0x%04h written while RUN is set with recovery on",
                                       addr));
      end
    endfunction

    task table_write(bit [3:0] sel, int addr, int data[$]);
      apb.table_write(sel, addr, data);
      foreach (data[i]) begin
        case (sel)
          TBL_COEF:   mcfg.coef[(addr + i) / 32][(addr + i) % 32] = sext(data[i], 16);
          TBL_DESC: begin
            if ((addr + i) % 2 == 0) mcfg.desc0[(addr + i) / 2] = data[i];
            else mcfg.sumh[(addr + i) / 2] = sext(data[i], SUMH_W);
          end
          TBL_POSMAP: mcfg.posmap[addr+i] = 16'(data[i] & 9'h1ff);
          TBL_GAIN:   mcfg.gain[addr+i] = data[i] & 16'hffff;
          TBL_SKEW:   mcfg.skew[addr+i] = data[i] & 16'hffff;
          TBL_FINE:   mcfg.fine[addr+i] = data[i] & 16'hffff;
          TBL_WALK:   mcfg.walk_write(addr + i, 32'(data[i]));
          default: ;
        endcase
      end
    endtask

    // ---- configuration --------------------------------------------------------
    function int kernel_coef(int k);
      return int'($floor(200.0 + 100.0 * $sin(3.141592653589793 * (k + 0.5) / 32.0) + 0.5));
    endfunction

    // A coefficient shift divides every coefficient by 2^coef_shift, rounded, so that
    // a smaller output shift keeps the block's S range.
    task load_kernel(int slot, int taps, int offset, int shift,
                     kernel_type_e kind = KERNEL_SYMMETRIC, nout_e nout = NOUT_2,
                     int coef_shift = 0);
      int coef[$];
      int desc[$];
      int sumh;
      int half;
      int scale;
      half  = (taps + 1) / 2;
      sumh  = 0;
      scale = 1 << coef_shift;
      if (kind == KERNEL_GENERAL) begin
        for (int k = 0; k < taps; k++) coef.push_back((kernel_coef(k) + scale / 2) / scale);
        foreach (coef[k]) sumh += coef[k];
      end else begin
        for (int k = 0; k < half; k++) coef.push_back((kernel_coef(k) + scale / 2) / scale);
        for (int k = 0; k < taps; k++) begin
          // the centre of an odd antisymmetric kernel is zero
          if (kind != KERNEL_ANTISYMMETRIC) sumh += coef[(k < half) ? k : taps - 1 - k];
          else if (k < taps - 1 - k) sumh += coef[k];
          else if (k > taps - 1 - k) sumh -= coef[taps-1-k];
        end
      end
      desc.push_back((int'(kind) << DESC_TYPE_LSB) | ((taps - 1) << DESC_LEN_LSB) |
                     (offset << DESC_OFFSET_LSB) | (int'(nout) << DESC_NOUT_LSB) |
                     (shift << DESC_SHIFT_LSB));
      desc.push_back(sumh & 32'h3f_ffff);
      table_write(TBL_COEF, slot * 32, coef);
      table_write(TBL_DESC, slot * 2, desc);
    endtask

    task load_tables();
      int data[$];
      load_kernel(KERNEL_SLOT, KERNEL_TAPS, KERNEL_OFFSET, KERNEL_SHIFT);
      data.delete();
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int iy = 0; iy < 64; iy++) begin
          for (int ix = 0; ix < 64; ix++) data.push_back(scanner.posmap_entry(ix, iy));
        end
      end
      table_write(TBL_POSMAP, 0, data);

      // a single-layer block needs the layer 0 halves only
      data.delete();
      for (int layer = 0; layer < (knobs.two_layer ? 2 : 1); layer++) begin
        foreach (scanner.light_yield[b, c]) data.push_back(scanner.gain_entry(b, c, layer));
      end
      table_write(TBL_GAIN, 0, data);
      data.delete();
      for (int layer = 0; layer < (knobs.two_layer ? 2 : 1); layer++) begin
        foreach (scanner.light_yield[b, c]) begin
          data.push_back(scanner.skew_entry(b, c, layer) & 16'hffff);
        end
      end
      table_write(TBL_SKEW, 0, data);
      data.delete();
      foreach (scanner.fine_real[b, c]) data.push_back(scanner.fine_entry(b, c));
      table_write(TBL_FINE, 0, data);
    endtask

    // SECTOR_ID takes a write only while STATUS.IDLE is set, so a test that
    // configures with RUN set keeps the sector it already holds.
    task configure(bit write_sector = 1);
      if (write_sector) reg_write(REG_SECTOR_ID, 32'(knobs.sector_id));
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        reg_write(reg_addr_t'(REG_TRIG_THRESH + 4 * b), 32'd120);
        reg_write(reg_addr_t'(REG_REARM_THRESH + 4 * b), 32'd60);
      end
      reg_write(REG_BLOCK_KERNEL, {8{4'(KERNEL_SLOT)}});
      reg_write(REG_PILEUP_LEN, 32'd32);
      reg_write(REG_MATCH_OFFSET, 32'd4);
      reg_write(REG_MATCH_TOL, 32'd8);
      reg_write(REG_E_LOW, 32'(knobs.e_low));
      reg_write(REG_E_HIGH, 32'(knobs.e_high));
      if (knobs.lt_enable) reg_write(REG_LT_LOG2, 32'(knobs.lt_log2));
      if (knobs.recovery_configured()) write_recovery();
      reg_write(REG_WINDOW, 32'(knobs.window));
      reg_write(REG_FAN, 32'h0000_ff00 | 32'h0000_00fe);
      reg_write(REG_LM_ESHIFT, 32'd8);
      foreach (imp[i]) begin
        scanner.sector_table[i] = (knobs.sector_id + 8 + i - 4) & 15;
        imp[i].sector           = scanner.sector_table[i];
        imp[i].link_delay       = int'(knobs.link_delay);
        imp[i].wm_cadence       = int'(knobs.wm_cadence);
        reg_write(reg_addr_t'(REG_IMPORT_CFG + 4 * i),
                  (32'(knobs.import_enable[i]) << IMPORT_EN) |
                  (32'(knobs.import_owned[i]) << IMPORT_OWNED) |
                  (32'(scanner.sector_table[i]) << IMPORT_SECTOR_LSB));
      end
    endtask

    // ---- time walk ------------------------------------------------------------------
    // WALK_CTRL takes a write only while STATUS.IDLE is set, which the caller ensures.
    task set_walk(bit enable);
      reg_write(REG_WALK_CTRL, 32'(enable) << WALK_CTRL_EN);
    endtask

    task write_walk_word(int addr, bit [31:0] data);
      table_write(TBL_WALK, addr, '{int'(data)});
    endtask

    task read_walk_word(int addr, output bit [31:0] data);
      int values[$];
      apb.table_read(TBL_WALK, addr, 1, values);
      data = (values.size() > 0) ? 32'(values[0]) : '0;
    endtask

    // Lowest and highest S that block b gives for the energies a run keeps: from the
    // lower window edge (ICS_E_LOW with recovery) up to 600 keV, over every crystal's
    // light yield and four sample phases.
    function void walk_sum_range(int b, output real low, output real high);
      real    amp[NUM_CHANNELS];
      real    sum;
      real    yield_low;
      real    yield_high;
      real    kev_low;
      real    kev_high;
      real    per_kev_low;
      real    per_kev_high;
      yield_low  = 10.0;
      yield_high = 0.0;
      for (int c = 0; c < 256; c++) begin
        for (int layer = 0; layer < (knobs.two_layer ? 2 : 1); layer++) begin
          if (scanner.yield_of(b, c, layer) < yield_low) yield_low = scanner.yield_of(b, c, layer);
          if (scanner.yield_of(b, c, layer) > yield_high) yield_high = scanner.yield_of(b, c, layer);
        end
      end
      kev_low  = real'(knobs.ics_enable ? knobs.ics_e_low : knobs.e_low) / ENERGY_PER_KEV;
      if (kev_low < TRIGGER_KEV) kev_low = TRIGGER_KEV;
      kev_high = WALK_KEV_HIGH;
      per_kev_low  = 0.0;
      per_kev_high = 0.0;
      foreach (amp[c]) amp[c] = scanner.amp_511 / scanner.shape_norm / 4.0;
      for (int phase = 0; phase < 4; phase++) begin
        sum = scanner.expected_sum(b, amp, longint'(phase) * 5000 + 64'd1000000) / 511.0;
        if (phase == 0 || sum < per_kev_low) per_kev_low = sum;
        if (phase == 0 || sum > per_kev_high) per_kev_high = sum;
      end
      low  = per_kev_low * kev_low * yield_low * WALK_RANGE_LOW;
      high = per_kev_high * kev_high * yield_high * WALK_RANGE_HIGH;
    endfunction

    // Descriptor and 16 continuous segments of block b from the scanner's curve: the
    // nodes at WALK_BASE + k 2^WALK_SHIFT are rounded and D is the step between them.
    function void fit_walk(int b, output int base, output int shift, output int start[WALK_SEGS],
                           output int rise[WALK_SEGS]);
      real low;
      real high;
      int  node[WALK_SEGS+1];
      walk_sum_range(b, low, high);
      if (walk_low[b] > 0.0) low = walk_low[b];
      if (walk_high[b] > 0.0) high = walk_high[b];
      base  = int'($floor(low));
      if (base < 0) base = 0;
      shift = 0;
      while (shift < 15 && real'(WALK_SEGS) * real'(longint'(1) << shift) < high - real'(base)) begin
        shift++;
      end
      for (int k = 0; k <= WALK_SEGS; k++) begin
        node[k] = int'($floor(scanner.walk_fraction(b, real'(base) + real'(k) * real'(longint'(1) << shift)) +
                              0.5));
      end
      for (int k = 0; k < WALK_SEGS; k++) begin
        start[k] = node[k];
        rise[k]  = node[k+1] - node[k];
      end
    endfunction

    task load_walk_block(int b, int base, int shift, int start[WALK_SEGS], int rise[WALK_SEGS]);
      int data[$];
      for (int k = 0; k < WALK_SEGS; k++) begin
        data.push_back(int'({16'(rise[k]), 16'(start[k])}));
      end
      table_write(TBL_WALK, b * WALK_SEGS, data);
      write_walk_word(TBL_WALK_DESC_BASE + b,
                      (32'(base) << WALK_BASE_LSB) | (32'(shift) << WALK_SHIFT_LSB));
    endtask

    task load_walk_curves();
      int base;
      int shift;
      int start[WALK_SEGS];
      int rise[WALK_SEGS];
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        fit_walk(b, base, shift, start, rise);
        load_walk_block(b, base, shift, start, rise);
        $display("walk block %0d: WALK_BASE %0d, WALK_SHIFT %0d, W[0] %0d, W[15] + D[15] %0d (fraction units)",
                 b, base, shift, start[0], start[WALK_SEGS-1] + rise[WALK_SEGS-1]);
      end
    endtask

    // ---- scatter recovery --------------------------------------------------------
    // ICS registers from the knobs. Runs without recovery skip these writes, which keeps
    // the clocks of their stimulus.
    task write_recovery();
      reg_write(REG_ICS_E_LOW, 32'(knobs.ics_e_low));
      reg_write(REG_ICS_WINDOW, 32'(knobs.ics_window));
      reg_write(REG_ICS_ADJ, adjacency_word(knobs.ics_adjacency, 0));
      reg_write(reg_addr_t'(REG_ICS_ADJ + 4), adjacency_word(knobs.ics_adjacency, 1));
    endtask

    // registers and knobs of the recovery together; CTRL.ICS_EN follows at once
    task set_recovery(bit enable, int ics_e_low, int ics_window = 1,
                      bit [63:0] adjacency = adjacency_rows(BLOCKS_ROW));
      knobs.ics_enable    = enable;
      knobs.ics_e_low     = ics_e_low;
      knobs.ics_window    = ics_window;
      knobs.ics_adjacency = adjacency;
      write_recovery();
      reg_write(REG_CTRL, ctrl_value(mcfg.run));
    endtask

    task set_ics_enable(bit enable);
      knobs.ics_enable = enable;
      reg_write(REG_CTRL, ctrl_value(mcfg.run));
    endtask

    // A deposit of energy E in one block with its TDC hit. The energy reached lies within
    // about 1 % of the request; a test that needs an exact energy reads the model's.
    function void place_partial(int block, int crystal, int energy, longint unsigned coarse,
                                int phase = 0, int tdc_latency = 4, int layer = 0);
      scanner.add_partial(block, crystal, energy, (coarse << FRAC_W) + longint'(phase),
                          tdc_latency, layer);
    endfunction

    // two deposits of one photon in two blocks, at one time unless other_phase is given
    function void place_scatter(int block, int crystal, int energy, int other, int other_crystal,
                                int other_energy, longint unsigned coarse, int phase = 0,
                                int other_phase = -1, int other_latency = 4);
      longint unsigned t_fx;
      t_fx = (coarse << FRAC_W) + longint'(phase);
      scanner.add_scatter_pair(block, crystal, real'(energy) / ENERGY_PER_KEV, other,
                               other_crystal, real'(other_energy) / ENERGY_PER_KEV, t_fx,
                               (other_phase < 0) ? t_fx :
                               (coarse << FRAC_W) + longint'(other_phase), 4, other_latency);
    endfunction

    function bit [31:0] ctrl_value(bit run);
      bit [31:0] ctrl;
      ctrl = ctrl_extra;
      ctrl[CTRL_RUN]         = run;
      ctrl[CTRL_REJECT_BOTH] = knobs.reject_both;
      ctrl[CTRL_DELAYED_EN]  = knobs.delayed_enable;
      if (knobs.lm_doi) ctrl[CTRL_LM_DOI] = 1'b1;
      if (knobs.ics_enable) ctrl[CTRL_ICS_EN] = 1'b1;
      if (knobs.lt_enable) ctrl[CTRL_LT_EN] = 1'b1;
      if (knobs.rs_enable) ctrl[CTRL_RS_EN] = 1'b1;
      if (knobs.lm_compress) ctrl[CTRL_LM_COMPRESS] = 1'b1;
      return ctrl;
    endfunction

    // ---- list-mode compression ----------------------------------------------------
    // settings that a CTRL write with RUN rising latches
    function pack_settings_t settings_written(bit [31:0] ctrl);
      pack_settings_t s;
      s = brg_pack_codec::settings(ctrl[CTRL_LM_COMPRESS], ctrl[CTRL_LM_DOI], mcfg.sector_id,
                                   mcfg.lm_eshift, mcfg.lm_tof_shift, mcfg.lm_tof_short,
                                   mcfg.lm_e_drop, mcfg.lm_e_short, mcfg.lm_e_base,
                                   mcfg.lm_flush);
      s.walk = mcfg.walk_enable;
      return s;
    endfunction

    // registers and CTRL.LM_COMPRESS, which take effect at the next RUN rise
    task set_packing(bit compress, int tof_shift = 0, int tof_short = int'(RST_LM_TOF_SHORT),
                     bit e_drop = 0, int e_short = int'(RST_LM_E_SHORT), int e_base = 0,
                     int flush = int'(RST_LM_FLUSH));
      knobs.lm_compress = compress;
      reg_write(REG_LM_TOF_SHIFT, 32'(tof_shift));
      reg_write(REG_LM_TOF_SHORT, 32'(tof_short));
      reg_write(REG_LM_E_DROP, 32'(e_drop));
      reg_write(REG_LM_E_SHORT, 32'(e_short));
      reg_write(REG_LM_E_BASE, 32'(e_base));
      reg_write(REG_LM_FLUSH, 32'(flush));
      reg_write(REG_CTRL, ctrl_value(mcfg.run));
    endtask

    // RUN as written at a clock
    function bit run_at(longint unsigned cycle);
      bit value;
      value = 0;
      foreach (run_write_cycles[k]) if (run_write_cycles[k] <= cycle) value = run_write_values[k];
      return value;
    endfunction

    function bit reset_between(longint unsigned after, longint unsigned through);
      foreach (lm.reset_cycles[k]) begin
        if (lm.reset_cycles[k] >= after && lm.reset_cycles[k] < through) return 1;
      end
      return 0;
    endfunction

    // settings latched at the last RUN rise before a clock, plain since a reset
    function pack_settings_t settings_at(longint unsigned cycle);
      longint unsigned last_reset;
      pack_settings_t  s;
      int              r;
      last_reset = 0;
      foreach (lm.reset_cycles[k]) if (lm.reset_cycles[k] < cycle) last_reset = lm.reset_cycles[k];
      r = -1;
      foreach (rise_cycles[k]) if (rise_cycles[k] <= cycle && rise_cycles[k] > last_reset) r = k;
      if (r >= 0) return rise_settings[r];
      s = brg_pack_codec::plain_settings(mcfg.lm_eshift);
      s.layer_format = format_at(cycle);
      return s;
    endfunction

    // clock index of a held word; tests clear words and nows, not the clocks
    function int cycle_index(int index);
      return lm.cycles.size() - lm.words.size() + index;
    endfunction

    // The latest RUN rise at or before a format word, with no reset between, is the
    // one that wrote it.
    function int rise_of(longint unsigned cycle);
      int r;
      r = -1;
      foreach (rise_cycles[k]) if (rise_cycles[k] <= cycle) r = k;
      if (r >= 0 && reset_between(rise_cycles[r], cycle)) r = -1;
      return r;
    endfunction

    // Decodes the stream into the plain view and checks every format word and packed
    // word on the way. A rise without a format word fails unless a reset followed it
    // before one could leave.
    function void decode_list_mode();
      int              k0;
      int              cur;
      int              r;
      bit              matched[int];
      longint unsigned window_start;
      longint unsigned previous;
      longint unsigned c;
      longint unsigned format_cycles_seen[$];
      bit [63:0]       w;
      if (decoded_size == lm.words.size() &&
          (lm.cycles.size() == 0 || decoded_last_cycle == lm.cycles[$])) begin
        return;
      end
      decoded_size       = lm.words.size();
      decoded_last_cycle = (lm.cycles.size() > 0) ? lm.cycles[$] : 0;
      plain.delete();
      plain_expect.delete();
      plain_nows.delete();
      plain_cycles.delete();
      word_expect.delete();
      word_rise.delete();
      format_words_seen = 0;
      foreach (padded_flushes[i]) padded_flushes[i] = 0;
      decoder = new(mcfg.lm_eshift);
      k0 = cycle_index(0);
      window_start = (k0 > 0) ? lm.cycles[k0-1] + 1 : 0;
      if (k0 > 0 && lm.words.size() > 0) decoder.begin_unsynced(settings_at(lm.cycles[k0]));
      cur = -1;
      previous = window_start;
      foreach (lm.words[i]) begin
        w = lm.words[i];
        c = lm.cycles[k0 + i];
        if (reset_between(previous, c)) begin
          decoder.reset(mcfg.lm_eshift);
          cur = -1;
        end
        previous = c;
        r = -1;
        if (brg_pack_codec::is_format_word(w)) begin
          format_words_seen++;
          format_cycles_seen.push_back(c);
          r = rise_of(c);
          if (r < 0 || rise_cycles[r] < window_start) begin
            fail($sformatf("format word %016h at word %0d follows no RUN rise", w, i));
          end else if (matched.exists(r)) begin
            fail($sformatf("format word %016h at word %0d is the second after the RUN rise at clock %0d",
                           w, i, rise_cycles[r]));
          end else begin
            matched[r] = 1;
            cur = r;
            if (w != brg_pack_codec::format_word(rise_settings[r])) begin
              fail($sformatf("format word %016h at word %0d, expected %016h (%s)", w, i,
                             brg_pack_codec::format_word(rise_settings[r]),
                             brg_pack_codec::text(rise_settings[r])));
            end
            cg_pack.sample(rise_settings[r].compress ? PACK_COVER_FORMAT_PACKED :
                                                       PACK_COVER_FORMAT_PLAIN);
          end
        end
        word_rise.push_back(cur);
        word_expect.push_back((cur >= 0) ? rise_settings[cur] : settings_at(c));
        decoder.take(w, i);
      end
      foreach (rise_cycles[k]) begin
        if (rise_cycles[k] < window_start || matched.exists(k)) continue;
        if (rises_grouped && grouped_rise(k, matched, format_cycles_seen)) continue;
        if (lm.words.size() > 0 && rise_cycles[k] > lm.cycles[$]) begin
          fail($sformatf("no format word after the RUN rise at clock %0d (none written since)",
                         rise_cycles[k]));
        end else if (!reset_between(rise_cycles[k], (k + 1 < rise_cycles.size()) ?
                                    rise_cycles[k+1] : vif.cycle)) begin
          fail($sformatf("no format word after the RUN rise at clock %0d", rise_cycles[k]));
        end
      end
      foreach (decoder.errors[i]) begin
        if (i < 8) fail($sformatf("list-mode decode: %s", decoder.errors[i]));
      end
      if (decoder.errors.size() > 8) fail($sformatf("list-mode decode: %0d errors", decoder.errors.size()));
      foreach (decoder.out[j]) begin
        plain.push_back(decoder.out[j]);
        plain_expect.push_back(word_expect[decoder.out[j].source]);
        plain_nows.push_back(lm.nows[decoder.out[j].source]);
        plain_cycles.push_back(lm.cycles[k0 + decoder.out[j].source]);
      end
      cover_packing();
    endfunction

    // a rise that shares the format word of a later rise, with no format word between them
    function bit grouped_rise(int k, bit matched[int], longint unsigned format_cycles_seen[$]);
      for (int m = k + 1; m < rise_cycles.size(); m++) begin
        if (reset_between(rise_cycles[k], rise_cycles[m])) return 0;
        if (!matched.exists(m)) continue;
        foreach (format_cycles_seen[f]) begin
          if (format_cycles_seen[f] >= rise_cycles[k] && format_cycles_seen[f] < rise_cycles[m]) return 0;
        end
        return 1;
      end
      return 0;
    endfunction

    // Record cases, and padded packed words by what ended them: a tag or format word
    // that follows within 16 clocks, a drain when RUN is clear, the timeout otherwise.
    function void cover_packing();
      int k0;
      k0 = cycle_index(0);
      foreach (plain[j]) begin
        if (!plain[j].from_record) continue;
        if (plain[j].settings.e_drop) cg_pack.sample(PACK_COVER_ENERGY_DROP);
        if (plain[j].settings.layer_format) cg_pack.sample(PACK_COVER_LAYER);
        if (plain[j].word[63:62] == LM_DELAYED) cg_pack.sample(PACK_COVER_DELAYED);
        if (plain[j].words_touched > 1) cg_pack.sample(PACK_COVER_SPLIT);
        if (plain[j].words_completed == 2) cg_pack.sample(PACK_COVER_TWO_WORDS);
        if (plain[j].ends_at_word_end) cg_pack.sample(PACK_COVER_WORD_END);
        cg_pack.sample(plain[j].long_codes[2] ? PACK_COVER_TOF_LONG : PACK_COVER_TOF_SHORT);
        if (!plain[j].settings.e_drop) begin
          for (int e = 0; e < 2; e++) begin
            cg_pack.sample(plain[j].long_codes[e] ? PACK_COVER_ENERGY_LONG :
                                                    PACK_COVER_ENERGY_SHORT);
          end
        end
      end
      foreach (decoder.padded_sources[p]) begin
        int i;
        int next;
        i = decoder.padded_sources[p];
        next = -1;
        for (int n = i + 1; n < lm.words.size(); n++) begin
          if (lm.words[n][63:62] == LM_TAG && !(lm.words[n][61:58] inside {TAG_TIME, TAG_GATE,
                                                                            TAG_FORMAT})) continue;
          if (lm.words[n][63:62] == LM_SNAPSHOT) continue;
          next = n;
          break;
        end
        if (next >= 0 && lm.cycles[k0 + next] - lm.cycles[k0 + i] > 16) next = -1;
        if (next >= 0 && lm.words[next][63:62] == LM_TAG && lm.words[next][61:58] == TAG_FORMAT) begin
          padded_flushes[2]++;
          cg_pack.sample(PACK_COVER_FLUSH_RISE);
        end else if (next >= 0 && lm.words[next][63:62] == LM_TAG) begin
          padded_flushes[0]++;
          cg_pack.sample(PACK_COVER_FLUSH_TAG);
        end else if (!run_at(lm.cycles[k0 + i])) begin
          padded_flushes[3]++;
          cg_pack.sample(PACK_COVER_FLUSH_DRAIN);
        end else begin
          padded_flushes[1]++;
          cg_pack.sample(PACK_COVER_FLUSH_TIMEOUT);
        end
      end
    endfunction

    // every RUN rise of the held stream latched LM_COMPRESS
    function bit all_runs_packed();
      longint unsigned window_start;
      int k0;
      bit any;
      k0 = cycle_index(0);
      window_start = (k0 > 0) ? lm.cycles[k0-1] + 1 : 0;
      any = 0;
      foreach (rise_cycles[k]) begin
        if (rise_cycles[k] < window_start) continue;
        if (!rise_settings[k].compress) return 0;
        any = 1;
      end
      return any;
    endfunction

    // plain-view words of one kind, with the settings expected for each
    function void plain_of_kind(bit [1:0] kind, output bit [63:0] words[$],
                                output pack_settings_t settings[$]);
      decode_list_mode();
      words.delete();
      settings.delete();
      foreach (plain[j]) begin
        if (plain[j].word[63:62] != kind) continue;
        words.push_back(plain[j].word);
        settings.push_back(plain_expect[j]);
      end
    endfunction

    task set_run(bit run);
      cover_pileups();
      reg_write(REG_CTRL, ctrl_value(run));
      foreach (imp[i]) imp[i].enable = run && knobs.import_enable[i];
      if (run) begin
        run_start     = vif.cycle;
        run_start_now = apb.last_now;
      end else begin
        run_cycles = vif.cycle - run_start;
      end
    endtask

    task report_status(string when);
      bit [31:0] status;
      apb.read(REG_STATUS, status);
      $display("STATUS 0x%08h %s", status, when);
    endtask

    // The bound is stretched while a live-time measurement is open, up to the end of its
    // last frame and one full sweep, because a frame that a beat ends is swept only once
    // now has passed it.
    task wait_idle(int bound = 20000);
      bit [31:0] status;
      longint    limit;
      limit = live_idle_bound(bound);
      for (longint i = 0; i < limit; i += 16) begin
        apb.read(REG_STATUS, status);
        if (status[STATUS_IDLE]) begin
          model.live.idle_seen();
          return;
        end
        repeat (16) @(posedge vif.clk);
      end
      fail($sformatf("STATUS.IDLE not set within %0d clocks, STATUS 0x%08h", limit, status));
    endtask

    function longint live_idle_bound(int bound);
      brg_live_measure ms;
      longint end_clocks;
      ms = model.live.current;
      if (ms == null) return bound;
      end_clocks = coarse_diff(((ms.last_now >> ms.log2) + 1) << ms.log2, vif.now) +
                   LIVE_SWEEP_START;
      if (end_clocks < 0) end_clocks = 0;
      return end_clocks + longint'(bound) + LIVE_SWEEP_CLOCKS;
    endfunction

    // ---- traffic --------------------------------------------------------------
    // A now behind the last call means the time base restarted under the traffic. The
    // scanner's times would then read as nearly 2^44 clocks to make up, so the run fails
    // instead of generating them.
    task traffic();
      forever begin
        repeat (32) @(posedge vif.clk);
        if (!traffic_on) continue;
        if (coarse_diff(vif.now, traffic_now) < 0) begin
          fail($sformatf("traffic across a restart of the time base: now 0x%011h after 0x%011h",
                         vif.now, traffic_now));
          traffic_on = 0;
          continue;
        end
        traffic_now = vif.now;
        scanner.generate_until(vif.now, 400);
      end
    endtask

    task run_traffic(int clocks);
      scanner.start_at(vif.now + 64);
      traffic_now = vif.now;
      traffic_on  = 1;
      repeat (clocks) @(posedge vif.clk);
      traffic_on = 0;
    endtask

    // ---- end of test ----------------------------------------------------------
    task read_counters();
      foreach (counters[i]) apb.read_counter(i, counters[i]);
    endtask

    task check_counter(int index, int expected, string name);
      if (counters[index] !== 32'(expected)) begin
        fail($sformatf("counter %s (%0d): read %0d, model %0d", name, index, counters[index],
                       expected));
      end
    endtask

    function int prompt_count(int i);
      return model.prompt.count[i];
    endfunction

    task check_all();
      int local_outcomes;
      int triggers;
      int losses;
      bit sorter_known;
      model.finish(vif.now);
      read_counters();
      cover_pileups();
      cover_counters();
      cover_prediction();

      // A full sorter releases a partial whose pair check may not be ready.
      if (counters[CNT_SORT_EARLY] != 0 && model.partials_q.size() > 0) begin
        model.cannot_predict($sformatf("SORT_EARLY %0d with partials in the sorter",
                                       counters[CNT_SORT_EARLY]));
      end
      sorter_known = model.sorter_known();
      foreach (model.unknown[i]) begin
        $display("model: sorter output not predicted: %s", model.unknown[i]);
      end
      if (sorter_known) begin
        compare_prompt();
        if (knobs.delayed_enable) compare_delayed();
        if (check_export) compare_export();
        check_tags();
      end else begin
        $display("model: export, list-mode words and coincidence counts not compared");
      end
      if (check_export) check_no_partials();

      // counters the model predicts
      check_counter(CNT_TRIGGERS, model.ingest.triggers, "TRIGGERS");
      check_counter(CNT_TAIL_TRIGGERS, model.ingest.tail_triggers, "TAIL_TRIGGERS");
      check_counter(CNT_PILEUP, model.pulse.pileups, "PILEUP");
      check_counter(CNT_PE_EVENTS, model.pulse.events, "PE_EVENTS");
      check_counter(CNT_SUM_ZERO, model.anger.sum_zero, "SUM_ZERO");
      check_counter(CNT_TDC_HITS, model.tdc.hits, "TDC_HITS");
      check_counter(CNT_TDC_DISCARD, model.tdc.discards, "TDC_DISCARD");
      if (model.class_open == 0) begin
        check_counter(CNT_ENERGY_REJECT, model.anger.energy_reject, "ENERGY_REJECT");
        check_counter(CNT_TDC_ORPHAN, model.match.tdc_orphan, "TDC_ORPHAN");
        check_counter(CNT_ADC_ORPHAN, model.match.adc_orphan, "ADC_ORPHAN");
        check_counter(CNT_SINGLES, model.match.singles, "SINGLES");
      end
      check_counter(CNT_IMPORT_SINGLES, model.import_singles, "IMPORT_SINGLES");
      check_counter(CNT_IMPORT_ORDER, model.import_order, "IMPORT_ORDER");
      if (sorter_known) begin
        for (int i = 0; i < COINC_NUM_CNT; i++) begin
          check_counter(CNT_P_PAIRS + i, model.prompt.count[i], $sformatf("P_%0d", i));
          if (knobs.delayed_enable) begin
            check_counter(CNT_D_PAIRS + i, model.delayed.count[i], $sformatf("D_%0d", i));
          end
        end
        check_counter(CNT_ICS_RECOVERED, model.ics_recovered, "ICS_RECOVERED");
        check_counter(CNT_ICS_UNPAIRED, model.ics_unpaired, "ICS_UNPAIRED");
      end
      check_partial_balance();
      check_counter(CNT_STALE, model.pulse.stale_records, "STALE");
      if (model.pulse.stale_open > 0) begin
        fail($sformatf("stimulus leaves the stale outcome of %0d records open, first trigger %0d",
                       model.pulse.stale_open, model.pulse.open_ids[0]));
      end
      if (!allow_losses) begin
        check_counter(CNT_QUEUE_OVF, 0, "QUEUE_OVF");
        check_counter(CNT_SORT_LATE, 0, "SORT_LATE");
        check_counter(CNT_LOCAL_OVF, 0, "LOCAL_OVF");
      end
      if (!allow_losses || expect_import_stale > 0) begin
        check_counter(CNT_IMPORT_STALE, expect_import_stale, "IMPORT_STALE");
      end

      // every local trigger reaches exactly one outcome
      triggers = int'(counters[CNT_TRIGGERS] + counters[CNT_TAIL_TRIGGERS]);
      local_outcomes = int'(counters[CNT_P_PAIRS] + counters[CNT_P_ELSEWHERE] +
                            counters[CNT_P_MULT_LOCAL] + counters[CNT_P_UNPAIRED_LOCAL] +
                            counters[CNT_P_OVF_LOCAL]);
      losses = int'(counters[CNT_QUEUE_OVF] + counters[CNT_STALE] + counters[CNT_PILEUP] +
                    counters[CNT_ENERGY_REJECT] + counters[CNT_ADC_ORPHAN] +
                    counters[CNT_SORT_LATE] + counters[CNT_ICS_UNPAIRED] +
                    counters[CNT_ICS_RECOVERED] + counters[CNT_LOCAL_OVF]);
      $display("loss accounting: triggers %0d, coincidence outcomes %0d, losses %0d",
               triggers, local_outcomes, losses);
      $display("losses: queue %0d, stale %0d, pile-up %0d, energy %0d, ADC orphan %0d, late %0d",
               counters[CNT_QUEUE_OVF], counters[CNT_STALE], counters[CNT_PILEUP],
               counters[CNT_ENERGY_REJECT], counters[CNT_ADC_ORPHAN], counters[CNT_SORT_LATE]);
      $display("scatter recovery: recovered %0d (model %0d), unpaired %0d (model %0d), %0d partials matched",
               counters[CNT_ICS_RECOVERED], model.ics_recovered, counters[CNT_ICS_UNPAIRED],
               model.ics_unpaired, model.match.partials);
      if (scanner.scatters_made > 0) report_scatter();
      if (triggers != int'(counters[CNT_QUEUE_OVF] + counters[CNT_STALE] + counters[CNT_PILEUP] +
                           counters[CNT_PE_EVENTS])) begin
        fail($sformatf("TRIGGERS + TAIL_TRIGGERS %0d, QUEUE_OVF + STALE + PILEUP + PE_EVENTS %0d",
                       triggers, counters[CNT_QUEUE_OVF] + counters[CNT_STALE] +
                       counters[CNT_PILEUP] + counters[CNT_PE_EVENTS]));
      end
      if (counters[CNT_PE_EVENTS] != counters[CNT_ENERGY_REJECT] + counters[CNT_ADC_ORPHAN] +
                                     counters[CNT_SINGLES]) begin
        fail($sformatf("PE_EVENTS %0d, ENERGY_REJECT + ADC_ORPHAN + SINGLES %0d",
                       counters[CNT_PE_EVENTS], counters[CNT_ENERGY_REJECT] +
                       counters[CNT_ADC_ORPHAN] + counters[CNT_SINGLES]));
      end
      if (triggers != local_outcomes + losses) begin
        fail($sformatf("loss accounting open: %0d triggers, %0d outcomes, %0d losses", triggers,
                       local_outcomes, losses));
      end
      $display("model: %0d local singles, %0d prompt pairs, %0d delayed pairs, %0d photons",
               model.local_q.size(), model.prompt.pairs.size(), model.delayed.pairs.size(),
               scanner.photons);
      write_vectors();
    endtask

    // Partials in the sorter end recovered, two to a single, or unpaired. Late partials
    // count in SORT_LATE with the singles, so only a bound holds when any single was late.
    task check_partial_balance();
      int ended;
      ended = 2 * int'(counters[CNT_ICS_RECOVERED]) + int'(counters[CNT_ICS_UNPAIRED]);
      if (model.class_open > 0) return;
      if (ended > model.match.partials ||
          ended < model.match.partials - int'(counters[CNT_SORT_LATE])) begin
        fail($sformatf("2 x ICS_RECOVERED + ICS_UNPAIRED %0d, %0d partials matched, SORT_LATE %0d",
                       ended, model.match.partials, counters[CNT_SORT_LATE]));
      end
    endtask

    // no exported single is a partial as it entered the sorter
    task check_no_partials();
      int leaks;
      int at_time[longint unsigned][$];
      longint unsigned t;
      bit [LINK_W-1:0] b;
      leaks = 0;
      foreach (model.partials_q[k]) at_time[model.partials_q[k].ts].push_back(k);
      foreach (exp.beats[i]) begin
        b = exp.beats[i];
        t = longint'(b[TIME_W-1:0]);
        if (b[LINK_TYPE_LSB+:2] != LINK_SINGLE || !at_time.exists(t)) continue;
        foreach (at_time[t][n]) begin
          if (int'(b[LINK_CRYSTAL_LSB+:CRYSTAL_W]) == model.partials_q[at_time[t][n]].crystal &&
              int'(b[LINK_ENERGY_LSB+:ENERGY_W]) == model.partials_q[at_time[t][n]].energy) begin
            if (leaks < 4) begin
              fail($sformatf("export: partial ts 0x%014h crystal 0x%04h energy %0d left as a single",
                             t, int'(b[LINK_CRYSTAL_LSB+:CRYSTAL_W]),
                             int'(b[LINK_ENERGY_LSB+:ENERGY_W])));
            end
            leaks++;
            break;
          end
        end
      end
      if (leaks > 4) fail($sformatf("export: %0d partials left as singles", leaks));
    endtask

    // expected recovery of the scanner's scatter photons against the counters
    function void report_scatter();
      scatter_expect_t x;
      x = scanner.scatter_expectation(mcfg.e_low, mcfg.e_high,
                                      mcfg.ics_enable ? mcfg.ics_e_low : 65536, mcfg.ics_window,
                                      mcfg.ics_adj, 4 * mcfg.pileup_len, mcfg.reject_both);
      $display("scatter: %0d photons, %0d with both deposits partial, %0d of them recoverable, %0d full first, %0d full second, %0d below ICS_E_LOW",
               x.photons, x.both_partial, x.recoverable, x.first_full, x.second_full,
               x.below_floor);
      $display("scatter: expected recovered fraction %.4f, %0d joins in the stream, %0d past pile-up, ICS_RECOVERED %0d",
               x.fraction, x.expected_joins, x.surviving_joins, counters[CNT_ICS_RECOVERED]);
    endfunction

    // Prompt words of the plain view, records decoded, against the model's pairs in the
    // settings of the run that wrote each word.
    task compare_prompt();
      bit [63:0] seen[$];
      pack_settings_t settings[$];
      bit [63:0] expected;
      int shown;
      plain_of_kind(LM_PROMPT, seen, settings);
      if (lm_drops) begin
        compare_with_drops_in(seen, settings, model.prompt.pairs,
                              int'(counters[CNT_LM_DROP_PROMPT]), "prompt");
        return;
      end
      if (seen.size() > 0 && model.prompt.pairs.size() == 0) fail("prompt words with none predicted");
      if (seen.size() != model.prompt.pairs.size()) begin
        fail($sformatf("prompt words: %0d seen, %0d expected", seen.size(),
                       model.prompt.pairs.size()));
      end
      shown = 0;
      for (int i = 0; i < seen.size() && i < model.prompt.pairs.size(); i++) begin
        expected = brg_pack_codec::expected_word(model.prompt.pairs[i], settings[i]);
        if (seen[i] != expected && shown < 8) begin
          fail($sformatf("prompt word %0d: seen %016h, expected %016h (t_open 0x%014h)", i,
                         seen[i], expected, model.prompt.pairs[i].t_open));
          shown++;
        end
      end
    endtask

    // seen words are the predicted ones in order, less the counted drops
    task compare_with_drops(bit [63:0] seen[$], m_pair_t pairs[$], int dropped, string kind);
      pack_settings_t settings[$];
      foreach (seen[k]) settings.push_back(brg_pack_codec::plain_settings(mcfg.lm_eshift));
      foreach (seen[k]) settings[k].layer_format = mcfg.lm_format;
      compare_with_drops_in(seen, settings, pairs, dropped, kind);
    endtask

    // the same, each seen word in the settings of its run
    task compare_with_drops_in(bit [63:0] seen[$], pack_settings_t settings[$],
                               m_pair_t pairs[$], int dropped, string kind);
      int k;
      k = 0;
      foreach (pairs[i]) begin
        if (k < seen.size() && seen[k] == brg_pack_codec::expected_word(pairs[i], settings[k])) k++;
      end
      if (k != seen.size()) begin
        fail($sformatf("%s word %0d (%016h) not predicted in order", kind, k, seen[k]));
      end
      if (pairs.size() - seen.size() != dropped) begin
        fail($sformatf("%s words: %0d predicted, %0d seen, %0d counted as dropped", kind,
                       pairs.size(), seen.size(), dropped));
      end
    endtask

    // Delayed words are not ordered, so they are matched as a multiset. Each seen word
    // is coded in the settings of the format word before it, and a pair left over is
    // counted in the settings of the last run that wrote a delayed word.
    task compare_delayed();
      int expected[bit [63:0]];
      int by_last[bit [63:0]][$];
      int extra;
      int missing;
      int pick;
      bit used[$];
      bit [63:0] word;
      bit [63:0] seen[$];
      pack_settings_t settings[$];
      pack_settings_t last;
      plain_of_kind(LM_DELAYED, seen, settings);
      last = (settings.size() > 0) ? settings[$] : settings_at(vif.cycle);
      foreach (model.delayed.pairs[i]) begin
        used.push_back(1'b0);
        by_last[brg_pack_codec::expected_word(model.delayed.pairs[i], last)].push_back(i);
      end
      extra = 0;
      foreach (seen[k]) begin
        pick = -1;
        if (settings[k] == last) begin
          while (pick < 0 && by_last.exists(seen[k]) && by_last[seen[k]].size() > 0) begin
            pick = by_last[seen[k]].pop_front();
            if (used[pick]) pick = -1;
          end
        end else begin
          foreach (model.delayed.pairs[i]) begin
            if (pick < 0 && !used[i]
                && seen[k] == brg_pack_codec::expected_word(model.delayed.pairs[i], settings[k])) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) used[pick] = 1'b1;
        else extra++;
      end
      foreach (model.delayed.pairs[i]) begin
        if (!used[i]) begin
          word = brg_pack_codec::expected_word(model.delayed.pairs[i], last);
          expected[word]++;
        end
      end
      if (extra > 0) fail($sformatf("%0d delayed words not predicted", extra));
      missing = 0;
      foreach (expected[w]) begin
        missing += expected[w];
        if (expected[w] > 0 && !lm_drops) fail($sformatf("delayed word %016h missing", w));
      end
      if (lm_drops && missing != int'(counters[CNT_LM_DROP_DELAYED])) begin
        fail($sformatf("delayed words: %0d missing, LM_DROP_DELAYED reads %0d", missing,
                       counters[CNT_LM_DROP_DELAYED]));
      end
    endtask

    task compare_export();
      m_single_t seen[$];
      m_single_t s;
      int k;
      int missing;
      foreach (exp.beats[i]) begin
        if (exp.beats[i][LINK_TYPE_LSB+:2] == LINK_SINGLE) begin
          s.ts      = longint'(exp.beats[i][TIME_W-1:0]);
          s.crystal = int'(exp.beats[i][LINK_CRYSTAL_LSB+:CRYSTAL_W]);
          s.energy  = int'(exp.beats[i][LINK_ENERGY_LSB+:ENERGY_W]);
          s.layer   = exp.beats[i][LINK_LAYER_BIT];
          seen.push_back(s);
          if (exp.beats[i][125:124] != 0 || exp.beats[i][119:LINK_LAYER_BIT+1] != 0) begin
            fail($sformatf("export beat %0d: reserved bits set, %032h", i, exp.beats[i]));
          end
        end else if (exp.beats[i][LINK_TYPE_LSB+:2] != LINK_WATERMARK) begin
          fail($sformatf("export beat %0d has type %0b", i, exp.beats[i][LINK_TYPE_LSB+:2]));
        end
      end

      // seen singles are the model's in order, less counted drops
      k = 0;
      missing = 0;
      foreach (model.local_q[i]) begin
        if (k < seen.size() && seen[k].ts == model.local_q[i].ts &&
            seen[k].crystal == model.local_q[i].crystal && seen[k].layer == model.local_q[i].layer &&
            seen[k].energy == model.local_q[i].energy) begin
          k++;
        end else begin
          missing++;
          if (missing <= 4) begin
            $display("export: model single ts 0x%014h crystal 0x%04h layer %0d energy %0d not seen",
                     model.local_q[i].ts, model.local_q[i].crystal, model.local_q[i].layer,
                     model.local_q[i].energy);
          end
        end
      end
      if (k != seen.size()) begin
        fail($sformatf("export: single %0d (ts 0x%014h crystal 0x%04h layer %0d) not predicted", k,
                       seen[k].ts, seen[k].crystal, seen[k].layer));
      end
      if (missing != int'(counters[CNT_EXPORT_DROP])) begin
        fail($sformatf("export: %0d singles missing, EXPORT_DROP reads %0d", missing,
                       counters[CNT_EXPORT_DROP]));
      end
    endtask

    // a time or gating tag splits the prompt words by their open time
    task check_tags();
      longint unsigned last_tag;
      bit have_tag;
      int p;
      longint unsigned t_tag;
      p = 0;
      have_tag = 0;
      if (lm_drops) return;
      decode_list_mode();
      foreach (plain[j]) begin
        bit [63:0] w;
        w = plain[j].word;
        if (w[63:62] == LM_PROMPT) begin
          if (have_tag && p < model.prompt.pairs.size() &&
              time_diff(model.prompt.pairs[p].t_open, last_tag << FRAC_W) < 0) begin
            fail($sformatf("prompt word %0d (t_open 0x%014h) after tag 0x%011h", p,
                           model.prompt.pairs[p].t_open, last_tag));
          end
          p++;
        end else if (w[63:62] == LM_TAG && w[61:58] inside {TAG_TIME, TAG_GATE}) begin
          t_tag = longint'(w[COARSE_W-1:0]);
          if (p < model.prompt.pairs.size() &&
              time_diff(model.prompt.pairs[p].t_open, t_tag << FRAC_W) < 0) begin
            fail($sformatf("tag 0x%011h written before prompt word %0d (t_open 0x%014h)", t_tag,
                           p, model.prompt.pairs[p].t_open));
          end
          last_tag = t_tag;
          have_tag = 1;
        end
      end
    endtask

    // ---- tags, drop tags and snapshots ----------------------------------------------
    longint unsigned time_tags[$];
    longint unsigned gate_tags[$];
    bit              gate_edges[$];
    longint unsigned drop_tag_sum;
    int              drop_tags;
    int              snapshot_words;
    int              snapshots_seen;
    bit [31:0]       snapshot_values[$][NUM_CNT];
    int              snapshot_sequence[$];

    // format latched at the last RUN rise, or since reset, before a clock
    function bit format_at(longint unsigned cycle);
      bit value;
      value = 0;
      foreach (format_cycles[k]) if (format_cycles[k] <= cycle) value = format_values[k];
      return value;
    endfunction

    // Tests clear the words and nows of the monitor as a whole, so the clocks of the
    // words still held are the last ones recorded.
    function bit format_of_word(int index);
      int k;
      k = lm.cycles.size() - lm.words.size() + index;
      if (k < 0) return mcfg.lm_format;
      return format_at(lm.cycles[k]);
    endfunction

    // splits the list-mode words by kind and checks their reserved fields
    task scan_list_mode();
      bit [63:0] w;
      int expected_index;
      bit [31:0] values[NUM_CNT];
      time_tags.delete();
      gate_tags.delete();
      gate_edges.delete();
      snapshot_values.delete();
      snapshot_sequence.delete();
      drop_tag_sum   = 0;
      drop_tags      = 0;
      snapshot_words = 0;
      expected_index = 0;
      decode_list_mode();
      foreach (lm.words[i]) begin
        w = lm.words[i];
        if (w[63:62] == LM_TAG) begin
          case (w[61:58])
            TAG_TIME: begin
              if (w[57] || w[54:44] != 0) fail($sformatf("time tag %016h: reserved bits set", w));
              if (w[TAG_FORMAT_BIT] != word_expect[i].layer_format ||
                  w[TAG_PACKED_BIT] != word_expect[i].compress) begin
                fail($sformatf("time tag %016h: format bit %0b and packed bit %0b, in use %0b and %0b",
                               w, w[TAG_FORMAT_BIT], w[TAG_PACKED_BIT],
                               word_expect[i].layer_format, word_expect[i].compress));
              end
              time_tags.push_back(longint'(w[43:0]));
            end
            TAG_GATE: begin
              if (w[56:44] != 0) fail($sformatf("gating tag %016h: reserved bits set", w));
              gate_tags.push_back(longint'(w[43:0]));
              gate_edges.push_back(w[57]);
            end
            TAG_DROP: begin
              if (w[57:32] != 0) fail($sformatf("drop tag %016h: reserved bits set", w));
              drop_tag_sum += longint'(w[31:0]);
              drop_tags++;
            end
            TAG_FRAME, TAG_DEAD, TAG_PAIR, TAG_FORMAT, TAG_RANDOMS: ;
            default: fail($sformatf("tag %016h of unknown subtype", w));
          endcase
        end else if (w[63:62] == LM_SNAPSHOT) begin
          snapshot_words++;
          if (w[47:32] != 0) fail($sformatf("snapshot word %016h: bits 47:32 set", w));
          if (int'(w[61:56]) != expected_index && !lm_drops) begin
            fail($sformatf("snapshot word %016h: index %0d, expected %0d", w, w[61:56],
                           expected_index));
          end
          expected_index = int'(w[61:56]);
          values[expected_index] = w[31:0];
          if (expected_index == NUM_CNT - 1) begin
            snapshot_values.push_back(values);
            snapshot_sequence.push_back(int'(w[55:48]));
          end
          expected_index = (expected_index + 1) % NUM_CNT;
        end
      end
      foreach (snapshot_sequence[k]) begin
        if (k > 0 && !lm_drops && snapshot_sequence[k] != ((snapshot_sequence[k-1] + 1) & 255)) begin
          fail($sformatf("snapshot %0d has sequence %0d after %0d", k, snapshot_sequence[k],
                         snapshot_sequence[k-1]));
        end
      end
      if (time_tags.size() > 0) $display("last time tag 0x%011h", time_tags[$]);
      $display("list mode: %0d words, %0d time tags, %0d gating tags, %0d drop tags (sum %0d), %0d snapshot words",
               lm.words.size(), time_tags.size(), gate_tags.size(), drop_tags, drop_tag_sum,
               snapshot_words);
      $display("list mode: %0d format words, %0d packed words, %0d records, %0d padded (tag %0d, timeout %0d, rise %0d, drain %0d)",
               format_words_seen, decoder.packed_words, decoder.records, decoder.padded_words,
               padded_flushes[0], padded_flushes[1], padded_flushes[2], padded_flushes[3]);
    endtask

    // every word written reached the port once the block is idle and the tags are off
    task check_list_mode_totals();
      bit [31:0] value;
      longint drops;
      longint dropped_time_tags;
      read_counters();
      cover_counters();
      scan_list_mode();
      drops = longint'(counters[CNT_LM_DROP_PROMPT]) + longint'(counters[CNT_LM_DROP_DELAYED]) +
              longint'(counters[CNT_LM_DROP_TAG]) + longint'(counters[CNT_LM_DROP_SNAPSHOT]) +
              longint'(counters[CNT_LM_DROP_LIVE]);
      if (counters[CNT_LM_WORDS] != 32'(lm.words.size())) begin
        fail($sformatf("LM_WORDS reads %0d, %0d words left the port", counters[CNT_LM_WORDS],
                       lm.words.size()));
      end
      if (counters[CNT_LM_PACKED_WORDS] != 32'(decoder.packed_words)) begin
        fail($sformatf("LM_PACKED_WORDS reads %0d, %0d packed words left the port",
                       counters[CNT_LM_PACKED_WORDS], decoder.packed_words));
      end
      if (counters[CNT_LM_COUNT_RECORDS] != 32'(decoder.records)) begin
        fail($sformatf("LM_COUNT_RECORDS reads %0d, %0d records decoded",
                       counters[CNT_LM_COUNT_RECORDS], decoder.records));
      end
      // One tag can be held when TAG_EN clears, and the specification leaves its fate open,
      // so it is reported and not failed. LM_DROP_TAG also counts gating tags, and in
      // compressed mode it counts only them, because a time tag is never dropped there.
      value = 32'(time_tags.size());
      dropped_time_tags = all_runs_packed() ? 0 : longint'(counters[CNT_LM_DROP_TAG]);
      if (counters[CNT_TIME_TAGS] < value ||
          longint'(counters[CNT_TIME_TAGS]) > longint'(value) + dropped_time_tags + 1) begin
        fail($sformatf("TIME_TAGS reads %0d, %0d time tags seen, LM_DROP_TAG %0d%s",
                       counters[CNT_TIME_TAGS], time_tags.size(), counters[CNT_LM_DROP_TAG],
                       all_runs_packed() ? ", compressed" : ""));
      end else if (longint'(counters[CNT_TIME_TAGS]) == longint'(value) + dropped_time_tags + 1) begin
        $display("note: TIME_TAGS reads %0d, one more than seen and dropped (held at TAG_EN clear)",
                 counters[CNT_TIME_TAGS]);
      end
      if (drop_tag_sum != drops) begin
        fail($sformatf("drop tags carry %0d, list-mode drop counters sum to %0d", drop_tag_sum,
                       drops));
      end
      if (drops > 0) begin
        apb.read(REG_IRQ_STATUS, value);
        if (!value[IRQ_LM_DROP]) fail("list-mode words dropped but IRQ_STATUS.LM_DROP clear");
      end
    endtask

    // ---- live time ----------------------------------------------------------------
    function bit live_in_use();
      return knobs.lt_enable || lm.live_all.size() > 0 || model.live.measures.size() > 0 ||
             model.live.current != null;
    endfunction

    // reserved bits of the live-time and randoms words
    function void check_live_format(bit [63:0] w);
      bit bad;
      bad = 0;
      case (w[61:58])
        TAG_FRAME: begin
          if (!w[LT_TRAILER_BIT]) begin
            bad = w[LT_LOG2_LSB+:LT_LOG2_W] < LT_LOG2_MIN || w[LT_LOG2_LSB+:LT_LOG2_W] > LT_LOG2_MAX;
          end else begin
            bad = w[31] != 0;
          end
        end
        TAG_DEAD: bad = w[55:35] != 0 || w[31:LT_DEAD_W] != 0;
        TAG_PAIR: bad = w[55:48] != 0;
        TAG_RANDOMS: begin
          if (!w[RS_END_BIT]) bad = w[44:40] != 0 || !w[RS_MANT_W-1];
          else bad = w[31:0] != 0;
        end
        default:  bad = 1;
      endcase
      if (bad) fail($sformatf("live-time word %016h: reserved bits set or field out of range", w));
    endfunction

    // observed live words split into frames by their frame number and trailer
    function void live_groups(output lt_seen_t groups[$]);
      lt_seen_t g;
      lt_seen_t blank;
      bit open;
      groups.delete();
      open = 0;
      foreach (lm.live_all[i]) begin
        bit [63:0] w;
        w = lm.live_all[i];
        check_live_format(w);
        if (open && (w[LT_FRAME_LSB+:LT_FRAME_W] != g.frame_bits ||
                     (w[61:58] == TAG_FRAME && !w[LT_TRAILER_BIT]))) begin
          groups.push_back(g);
          open = 0;
        end
        if (!open) begin
          // a struct that holds a queue takes no default pattern in every simulator
          g = blank;
          g.frame_bits = int'(w[LT_FRAME_LSB+:LT_FRAME_W]);
          open = 1;
        end
        g.words.push_back(w);
        case (w[61:58])
          TAG_FRAME: begin
            if (!w[LT_TRAILER_BIT]) begin
              g.has_header = 1;
              g.header     = w;
            end else begin
              g.has_trailer = 1;
              g.trailer     = w;
            end
          end
          TAG_DEAD: begin
            g.dead[int'(w[LT_BLOCK_LSB+:3])] = longint'(w[LT_DEAD_W-1:0]);
            g.dead_words++;
          end
          TAG_PAIR: begin
            g.pairs++;
            g.singles += longint'(w[LT_ODD_LSB+:LT_COUNT_W]) + longint'(w[LT_COUNT_W-1:0]);
          end
          TAG_RANDOMS: begin
            if (w[RS_END_BIT]) begin
              g.has_randoms_trailer = 1;
              g.randoms_trailer     = w;
            end else begin
              g.estimates++;
              g.randoms_sum += randoms_value(w);
            end
          end
          default: ;
        endcase
        if (w[61:58] == TAG_FRAME && w[LT_TRAILER_BIT]) begin
          groups.push_back(g);
          open = 0;
        end
      end
      if (open) groups.push_back(g);
    endfunction

    // R of an estimate word, m * 2^e
    static function real randoms_value(bit [63:0] w);
      int exponent;
      exponent = sext(int'(w[RS_EXP_LSB+:RS_EXP_W]), RS_EXP_W);
      return real'(w[RS_MANT_W-1:0]) * (2.0 ** exponent);
    endfunction

    // a live word against the model's, with the stop flag free where the model leaves it open
    function bit live_word_matches(bit [63:0] seen, bit [63:0] expected, bit stop_open,
                                   bit mask_loss);
      bit [63:0] mask;
      mask = '1;
      if (stop_open && seen[61:58] == TAG_FRAME && !seen[LT_TRAILER_BIT]) mask[LT_STOP_BIT] = 0;
      if (mask_loss && seen[61:58] == TAG_FRAME && seen[LT_TRAILER_BIT]) begin
        mask[LT_LOST_LSB+:11]    = '0;
        mask[LT_WRITTEN_LSB+:11] = '0;
      end
      if (mask_loss && seen[61:58] == TAG_RANDOMS && seen[RS_END_BIT]) begin
        mask[RS_LOST_LSB+:RS_WORD_COUNT_W]    = '0;
        mask[RS_WRITTEN_LSB+:RS_WORD_COUNT_W] = '0;
      end
      return (seen & mask) == (expected & mask);
    endfunction

    function void dump_live_frame(lt_seen_t seen, m_frame_t expected);
      int n;
      n = (seen.words.size() > expected.words.size()) ? seen.words.size() : expected.words.size();
      if (n > 40) n = 40;
      $display("  seen              model");
      for (int i = 0; i < n; i++) begin
        $display("  %s  %s", (i < seen.words.size()) ? $sformatf("%016h", seen.words[i]) : "                ",
                 (i < expected.words.size()) ? $sformatf("%016h", expected.words[i]) : "");
      end
    endfunction

    // every live word against the model, the live-time counters and the identity of
    // the loss accounting
    task check_live();
      lt_seen_t groups[$];
      m_frame_t expected[$];
      int       next;
      int       frames_due;
      int       lost_sum;
      int       missing;
      bit       exact;
      longint   pair_sum;
      longint   local_outcomes;

      model.live.finish(model.live_stream, vif.now);
      for (int i = CNT_LT_FRAMES; i <= CNT_LM_DROP_LIVE; i++) apb.read_counter(i, counters[i]);
      for (int i = CNT_P_PAIRS; i <= CNT_P_OVF_IMPORT; i++) apb.read_counter(i, counters[i]);
      live_groups(groups);
      expected = model.live.frames;
      exact    = model.sorter_known() && model.live.exact();
      foreach (model.live.unknown[i]) $display("model: live time not predicted: %s", model.live.unknown[i]);
      if (!model.sorter_known()) $display("model: live-time pair words not predicted (sorter output open)");

      // identities that hold whatever the model knows
      lost_sum = 0;
      pair_sum = 0;
      foreach (groups[g]) begin
        pair_sum += groups[g].singles;
        if (!groups[g].has_trailer) continue;
        lost_sum += int'(groups[g].trailer[LT_LOST_LSB+:11]);
        if (int'(groups[g].trailer[LT_WRITTEN_LSB+:11]) != groups[g].pairs) begin
          fail($sformatf("live frame %0d (mod 4): trailer says %0d pair words written, %0d seen",
                         groups[g].frame_bits, groups[g].trailer[LT_WRITTEN_LSB+:11],
                         groups[g].pairs));
        end
        if (groups[g].has_randoms_trailer) begin
          lost_sum += int'(groups[g].randoms_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W]);
          if (int'(groups[g].randoms_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]) != groups[g].estimates) begin
            fail($sformatf("live frame %0d (mod 4): randoms trailer says %0d estimate words written, %0d seen",
                           groups[g].frame_bits,
                           groups[g].randoms_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W],
                           groups[g].estimates));
          end
        end else if (groups[g].estimates > 0) begin
          fail($sformatf("live frame %0d (mod 4): %0d estimate words without a randoms trailer",
                         groups[g].frame_bits, groups[g].estimates));
        end
        if (counters[CNT_LM_DROP_LIVE] == 0 && groups[g].has_header && groups[g].dead_words != NUM_BLOCKS) begin
          fail($sformatf("live frame %0d (mod 4): %0d dead words", groups[g].frame_bits,
                         groups[g].dead_words));
        end
      end
      if (lost_sum > int'(counters[CNT_LM_DROP_LIVE])) begin
        fail($sformatf("trailers report %0d lost pair and estimate words, LM_DROP_LIVE reads %0d", lost_sum,
                       counters[CNT_LM_DROP_LIVE]));
      end
      if (counters[CNT_LM_DROP_LIVE] == 0 && int'(counters[CNT_LT_FRAMES]) != groups.size()) begin
        fail($sformatf("LT_FRAMES reads %0d, %0d frames seen", counters[CNT_LT_FRAMES], groups.size()));
      end

      // the model's frames in order, each seen whole or, past a deadline, in part
      if (exact) begin
        next       = 0;
        frames_due = 0;
        missing    = 0;
        foreach (expected[e]) if (!expected[e].optional) frames_due++;
        foreach (expected[e]) begin
          int k;
          if (next >= groups.size() || groups[next].frame_bits != int'(expected[e].frame & 3)) begin
            if (!expected[e].optional) begin
              fail($sformatf("live frame %0d (start 0x%011h) not seen", expected[e].frame,
                             expected[e].frame << model.live.frames_log2(e)));
              missing += expected[e].words.size();
            end
            continue;
          end
          k = 0;
          foreach (groups[next].words[i]) begin
            while (k < expected[e].words.size() &&
                   !live_word_matches(groups[next].words[i], expected[e].words[k],
                                      expected[e].stop_open, counters[CNT_LM_DROP_LIVE] > 0)) begin
              k++;
              missing++;
            end
            if (k >= expected[e].words.size()) begin
              fail($sformatf("live frame %0d: word %016h not expected (word %0d of the frame)",
                             expected[e].frame, groups[next].words[i], i));
              dump_live_frame(groups[next], expected[e]);
              break;
            end
            k++;
          end
          missing += expected[e].words.size() - k;
          if (groups[next].has_trailer && int'(groups[next].trailer[LT_WRITTEN_LSB+:11]) +
              int'(groups[next].trailer[LT_LOST_LSB+:11]) != expected[e].pairs) begin
            fail($sformatf("live frame %0d: written %0d + lost %0d, model %0d pair words",
                           expected[e].frame, groups[next].trailer[LT_WRITTEN_LSB+:11],
                           groups[next].trailer[LT_LOST_LSB+:11], expected[e].pairs));
          end
          if (groups[next].has_randoms_trailer &&
              int'(groups[next].randoms_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W]) +
              int'(groups[next].randoms_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W]) != expected[e].estimates) begin
            fail($sformatf("live frame %0d: written %0d + lost %0d, model %0d estimate words",
                           expected[e].frame,
                           groups[next].randoms_trailer[RS_WRITTEN_LSB+:RS_WORD_COUNT_W],
                           groups[next].randoms_trailer[RS_LOST_LSB+:RS_WORD_COUNT_W],
                           expected[e].estimates));
          end
          next++;
        end
        if (next < groups.size()) begin
          fail($sformatf("%0d live frames seen beyond the %0d the model holds", groups.size() - next,
                         expected.size()));
        end
        if (missing != int'(counters[CNT_LM_DROP_LIVE])) begin
          fail($sformatf("%0d live words of the model not seen, LM_DROP_LIVE reads %0d", missing,
                         counters[CNT_LM_DROP_LIVE]));
        end
        check_counter(CNT_LT_DROP, model.live.lt_drop, "LT_DROP");
        check_counter(CNT_LT_SATURATED, model.live.saturated, "LT_SATURATED");
        if (counters[CNT_LT_FRAMES] < frames_due || counters[CNT_LT_FRAMES] > expected.size()) begin
          fail($sformatf("LT_FRAMES reads %0d, model %0d to %0d", counters[CNT_LT_FRAMES],
                         frames_due, expected.size()));
        end
      end else begin
        $display("model: live words checked for format and trailer identities only");
      end

      // live time ends no single: counted pairs and LT_DROP against the local outcomes
      local_outcomes = longint'(counters[CNT_P_PAIRS]) + longint'(counters[CNT_P_ELSEWHERE]) +
                       longint'(counters[CNT_P_MULT_LOCAL]) + longint'(counters[CNT_P_UNPAIRED_LOCAL]) +
                       longint'(counters[CNT_P_OVF_LOCAL]);
      $display("live-time identity: pair-word singles %0d + LT_DROP %0d = %0d, local prompt outcomes %0d",
               pair_sum, counters[CNT_LT_DROP], pair_sum + longint'(counters[CNT_LT_DROP]),
               local_outcomes);
      if (model.live.every_run_measured() && counters[CNT_LT_SATURATED] == 0 && lost_sum == 0 &&
          counters[CNT_LM_DROP_LIVE] == 0 && pair_sum + longint'(counters[CNT_LT_DROP]) != local_outcomes) begin
        fail("live-time identity open: pair-word singles and LT_DROP differ from the local prompt outcomes");
      end
      report_live(groups);
    endtask

    // frames seen, with dead fraction per block against the Poisson figures
    function void report_live(lt_seen_t groups[$]);
      lt_frame_summary_t rows[$];
      lt_summary(rows);
      $display("live time: %0d frames, LT_FRAMES %0d, LT_SATURATED %0d, LT_DROP %0d, LM_DROP_LIVE %0d",
               groups.size(), counters[CNT_LT_FRAMES], counters[CNT_LT_SATURATED],
               counters[CNT_LT_DROP], counters[CNT_LM_DROP_LIVE]);
      foreach (rows[i]) print_frame_summary(rows[i]);
    endfunction

    // Per-frame summary from the words seen. The trigger rate of each block in the frame
    // comes from the model's triggers, and the Poisson figures take it as the rate of
    // independent triggers: keep-first loses the P - 1 strobes after each trigger, and
    // reject-both also the P - 1 before it.
    function void lt_summary(output lt_frame_summary_t rows[$]);
      lt_seen_t groups[$];
      lt_frame_summary_t r;
      live_groups(groups);
      rows.delete();
      foreach (groups[g]) begin
        longint start;
        int     log2;
        r = '{default: 0};
        r.frame_bits = groups[g].frame_bits;
        r.complete   = groups[g].has_header && groups[g].has_trailer;
        if (groups[g].has_header) begin
          log2    = int'(groups[g].header[LT_LOG2_LSB+:LT_LOG2_W]);
          start   = longint'(groups[g].header[COARSE_W-1:0]);
          r.start = start;
          r.log2  = log2;
          r.open_flag = groups[g].header[LT_OPEN_BIT];
          r.stop_flag = groups[g].header[LT_STOP_BIT];
        end
        if (groups[g].has_trailer) r.span = longint'(groups[g].trailer[LT_SPAN_W-1:0]);
        r.singles = groups[g].singles;
        for (int b = 0; b < NUM_BLOCKS; b++) begin
          real strobes;
          real rate;
          int  p;
          r.dead[b] = groups[g].dead[b];
          strobes   = real'(r.span) / 4.0;
          r.dead_fraction[b] = (strobes > 0.0) ? real'(r.dead[b]) / strobes : 0.0;
          r.triggers[b] = 0;
          if (groups[g].has_header) begin
            foreach (model.ingest.fired[i]) begin
              if (model.ingest.fired[i].block == b &&
                  (longint'(model.ingest.fired[i].coarse) >> log2) == (start >> log2)) begin
                r.triggers[b]++;
              end
            end
          end
          rate = (strobes > 0.0) ? real'(r.triggers[b]) / strobes : 0.0;
          p    = mcfg.pileup_len;
          r.poisson_keep[b]   = 1.0 - $exp(-rate * real'(p - 1));
          r.poisson_reject[b] = 1.0 - $exp(-2.0 * rate * real'(p - 1));
        end
        rows.push_back(r);
      end
    endfunction

    function void print_frame_summary(lt_frame_summary_t r);
      string line;
      $display("live frame start 0x%011h (k mod 4 = %0d), 2^%0d, open %0b, stop %0b, span %0d, singles %0d%s",
               r.start, r.frame_bits, r.log2, r.open_flag, r.stop_flag, r.span, r.singles,
               r.complete ? "" : ", incomplete");
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        $display("  block %0d: dead %0d (%.4f), %0d triggers, Poisson keep-first %.4f, reject-both %.4f",
                 b, r.dead[b], r.dead_fraction[b], r.triggers[b], r.poisson_keep[b],
                 r.poisson_reject[b]);
      end
    endfunction

    // ---- live-time helpers for tests -----------------------------------------------
    // LT_EN and LT_LOG2 from the next RUN rise
    task lt_enable(int log2);
      knobs.lt_enable = 1;
      knobs.lt_log2   = log2;
      reg_write(REG_LT_LOG2, 32'(log2));
      reg_write(REG_CTRL, ctrl_value(mcfg.run));
    endtask

    task lt_disable();
      knobs.lt_enable = 0;
      reg_write(REG_CTRL, ctrl_value(mcfg.run));
    endtask

    // first clock of the next frame of now, with the LT_LOG2 in use
    task lt_wait_boundary();
      longint unsigned target;
      int log2;
      log2   = (model.live.current != null) ? model.live.current.log2 : mcfg.lt_log2_used();
      target = (((vif.now >> log2) + 1) << log2) & COARSE_MASK;
      while (coarse_diff(vif.now, target) < 0) @(posedge vif.clk);
    endtask

    // RUN cleared, the stream drained and the last frame swept, then every live word checked
    task lt_finish();
      if (mcfg.run) set_run(0);
      wait_idle();
      check_live();
    endtask

    // ---- vectors for the double-precision model --------------------------------
    function void write_vectors();
      int fd;
      m_single_t s;
      if (vector_file == "") return;
      fd = $fopen(vector_file, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s", vector_file));
        return;
      end
      $fdisplay(fd, "# kind fields");
      foreach (scanner.fine_real[b, c]) $fdisplay(fd, "fine %0d %0d %.6f", b, c, scanner.fine_real[b][c]);
      $fwrite(fd, "posmap");
      for (int iy = 0; iy < 64; iy++) begin
        for (int ix = 0; ix < 64; ix++) $fwrite(fd, " %0d", mcfg.posmap[iy*64+ix]);
      end
      $fwrite(fd, "\n");
      foreach (model.records[i]) $fdisplay(fd, "%s", model.records[i]);
      foreach (model.prompt.pairs[i]) begin
        $fdisplay(fd, "tof %0d %0d %0d %0d %0d", model.prompt.pairs[i].tof,
                  model.prompt.pairs[i].ts_a, model.prompt.pairs[i].ts_b,
                  model.prompt.pairs[i].id_a, model.prompt.pairs[i].id_b);
      end
      $fclose(fd);
    endfunction

    // ---- one whole run ----------------------------------------------------------
    task bring_up();
      start();
      reset();
      repeat (4) @(posedge vif.clk);
      adc.enable = 1;
      tdc.enable = 1;
      check_time();
      configure();
      report_status("before table loading");
      load_tables();
      if (knobs.walk_en) begin
        load_walk_curves();
        set_walk(1);
      end
      repeat (400) @(posedge vif.clk);
    endtask

    task drain_and_check();
      repeat (DRAIN_CLOCKS) @(posedge vif.clk);
      check_all();
      set_run(0);
      wait_idle();
      if (live_in_use()) check_live();
    endtask

    function void report();
      if (apb.table_refusals > 0) begin
        $display("table accesses refused with PSLVERR while STATUS.IDLE was set before: %0d",
                 apb.table_refusals);
      end
      if (errors == 0 && apb.errors_seen == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors + apb.errors_seen);
    endfunction
  endclass

endpackage
