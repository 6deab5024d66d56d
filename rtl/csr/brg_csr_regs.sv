// =============================================================================
// brg_csr_regs.sv : register map, configuration and read mux
// =============================================================================

module brg_csr_regs
  import brg_pkg::*;
  import brg_reg_pkg::*;
#(
    localparam int NUM_CMD = CMD_CNT_CLEAR + 1
) (
    input logic clk,
    input logic rst_n,

    // access
    input  reg_addr_t                  addr,
    input  logic                       read_capture,
    input  logic                       write_en,
    input  logic      [APB_DATA_W-1:0] write_data,
    input  logic      [APB_STRB_W-1:0] write_strb,
    output logic      [APB_DATA_W-1:0] read_data,
    output logic                       addr_mapped,
    output logic                       addr_read_only,
    output logic                       addr_tbl_data,
    output logic                       addr_idle_write,

    // read-only sources
    input logic                                 idle,
    input logic                                 cd_done,
    input logic    [NUM_IMPORTS-1:0]            import_stale,
    input logic    [  NUM_UNITS-1:0]            unit_idle,
    input logic    [    NUM_IRQ-1:0]            irq_status,
    input coarse_t                              now,
    input logic    [    NUM_CNT-1:0][CNT_W-1:0] counters,

    // table window
    input  logic                  tbl_advance,
    output logic [ TBL_SEL_W-1:0] tbl_sel,
    output logic [TBL_ADDR_W-1:0] tbl_addr,

    // write-only actions
    output logic [NUM_CMD-1:0] cmd_request,
    output logic [NUM_IRQ-1:0] irq_clear,

    // configuration
    output cfg_t                    cfg,
    output logic    [  NUM_IRQ-1:0] irq_mask,
    output logic                    cg_enable,
    output logic    [NUM_UNITS-1:0] cg_force,
    output coarse_t                 time_preset
);

  localparam int CTRL_W = CTRL_RS_EN + 1;
  localparam int PRESET_H_W = COARSE_W - APB_DATA_W;
  localparam int SPEC_XTAL_W = LOCAL_XTAL_W;
  localparam int KERNEL_MAP_W = NUM_BLOCKS * SLOT_W;
  localparam int ICS_ADJ_WORDS = NUM_BLOCKS * NUM_BLOCKS / APB_DATA_W;

  // array regions: base bits above the entry index
  localparam int THRESH_IDX_W = $clog2(NUM_BLOCKS);
  localparam int IMPORT_IDX_W = $clog2(NUM_IMPORTS);
  localparam int SPEC_IDX_W = $clog2(SPEC_SELECTS);
  localparam int WORD_LSB = 2;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic        [      CTRL_W-1:0]                  ctrl_q;
  logic        [    SECTOR_W-1:0]                  sector_id_q;
  logic                                            walk_enable_q;
  logic                                            cg_enable_q;
  logic        [   NUM_UNITS-1:0]                  cg_force_q;
  logic        [     NUM_IRQ-1:0]                  irq_mask_q;
  logic        [  APB_DATA_W-1:0]                  preset_low_q;
  logic        [  PRESET_H_W-1:0]                  preset_high_q;
  logic        [  PRESET_H_W-1:0]                  now_high_q;
  logic        [BASELINE_HOLD_W-1:0]               baseline_hold_q;
  logic        [ BLOCK_SUM_W-1:0]                  pileup_step_q;
  logic        [PILEUP_LEN_W-1:0]                  pileup_len_q;
  logic        [FREEZE_MAX_W-1:0]                  freeze_max_q;
  logic        [KERNEL_MAP_W-1:0]                  block_kernel_q;
  logic        [    ENERGY_W-1:0]                  e_low_q;
  logic        [    ENERGY_W-1:0]                  e_high_q;
  logic        [     BLOCK_W-1:0]                  flood_block_q;
  logic        [SPEC_SHIFT_W-1:0]                  spec_shift_q;
  logic        [     BLOCK_W-1:0]                  cd_block_q;
  logic        [   CD_LOG2_W-1:0]                  cd_log2_q;
  logic        [MATCH_OFFSET_W-1:0]                match_offset_q;
  logic        [ MATCH_TOL_W-1:0]                  match_tol_q;
  logic        [HIT_TIMEOUT_W-1:0]                 hit_timeout_q;
  logic        [SORT_LATENCY_W-1:0]                sort_latency_q;
  logic        [WM_INTERVAL_W-1:0]                 wm_interval_q;
  logic        [STALE_LIMIT_W-1:0]                 stale_limit_q;
  logic        [    ENERGY_W-1:0]                  ics_e_low_q;
  logic        [ICS_WINDOW_W-1:0]                  ics_window_q;
  logic        [ICS_ADJ_WORDS-1:0][APB_DATA_W-1:0] ics_adj_q;
  logic        [    WINDOW_W-1:0]                  window_q;
  logic        [ NUM_SECTORS-1:0]                  fan_q;
  logic        [     DELAY_W-1:0]                  delay_offset_q;
  logic        [ LM_ESHIFT_W-1:0]                  lm_eshift_q;
  logic        [TAG_INTERVAL_W-1:0]                tag_interval_q;
  logic        [SNAP_INTERVAL_W-1:0]               snap_interval_q;
  logic        [   LT_LOG2_W-1:0]                  lt_log2_q;
  logic        [PACK_TOF_SHIFT_W-1:0]              lm_tof_shift_q;
  logic        [PACK_TOF_SHORT_W-1:0]              lm_tof_short_q;
  logic                                            lm_e_drop_q;
  logic        [PACK_E_SHORT_W-1:0]                lm_e_short_q;
  logic        [PACK_E_BASE_W-1:0]                 lm_e_base_q;
  logic        [PACK_FLUSH_W-1:0]                  lm_flush_q;
  logic        [  NUM_BLOCKS-1:0][BLOCK_SUM_W-1:0] trig_thresh_q;
  logic        [  NUM_BLOCKS-1:0][BLOCK_SUM_W-1:0] rearm_thresh_q;
  import_cfg_t [ NUM_IMPORTS-1:0]                  import_q;
  spec_sel_t   [SPEC_SELECTS-1:0]                  spec_sel_q;
  logic        [   TBL_SEL_W-1:0]                  tbl_sel_q;
  logic        [  TBL_ADDR_W-1:0]                  tbl_addr_q;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                                            aligned;
  logic                                            in_trig;
  logic                                            in_rearm;
  logic                                            in_import;
  logic                                            in_spec;
  logic                                            in_counter;
  logic        [THRESH_IDX_W-1:0]                  thresh_index;
  logic        [IMPORT_IDX_W-1:0]                  import_index;
  logic        [  SPEC_IDX_W-1:0]                  spec_index;
  logic        [   CNT_IDX_W-1:0]                  counter_index;
  logic        [  APB_DATA_W-1:0]                  byte_mask;
  logic        [  APB_DATA_W-1:0]                  merged;
  logic        [  APB_DATA_W-1:0]                  status_word;

  function automatic logic in_array(input reg_addr_t address, input reg_addr_t base,
                                    input int index_w);
    reg_addr_t upper_mask;
    upper_mask = ~reg_addr_t'((1 << (index_w + WORD_LSB)) - 1);
    return (address & upper_mask) == base;
  endfunction

  assign aligned       = (addr[WORD_LSB-1:0] == '0);
  assign in_trig       = aligned && in_array(addr, REG_TRIG_THRESH, THRESH_IDX_W);
  assign in_rearm      = aligned && in_array(addr, REG_REARM_THRESH, THRESH_IDX_W);
  assign in_import     = aligned && in_array(addr, REG_IMPORT_CFG, IMPORT_IDX_W);
  assign in_spec       = aligned && in_array(addr, REG_SPEC_SEL, SPEC_IDX_W);
  assign in_counter    = aligned && in_array(addr, REG_COUNTER, CNT_IDX_W);
  assign thresh_index  = addr[WORD_LSB+:THRESH_IDX_W];
  assign import_index  = addr[WORD_LSB+:IMPORT_IDX_W];
  assign spec_index    = addr[WORD_LSB+:SPEC_IDX_W];
  assign counter_index = addr[WORD_LSB+:CNT_IDX_W];

  always_comb begin
    status_word                                   = '0;
    status_word[STATUS_IDLE]                      = idle;
    status_word[STATUS_CD_DONE]                   = cd_done;
    status_word[STATUS_IMPORT_STALE+:NUM_IMPORTS] = import_stale;
    status_word[STATUS_UNIT_IDLE+:NUM_UNITS]      = unit_idle;
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  always_comb begin
    read_data       = '0;
    addr_mapped     = aligned;
    addr_read_only  = 1'b0;
    addr_tbl_data   = 1'b0;
    addr_idle_write = 1'b0;

    if (in_trig) begin
      read_data = APB_DATA_W'(trig_thresh_q[thresh_index]);
    end else if (in_rearm) begin
      read_data = APB_DATA_W'(rearm_thresh_q[thresh_index]);
    end else if (in_import) begin
      read_data[IMPORT_EN]                   = import_q[import_index].enable;
      read_data[IMPORT_OWNED]                = import_q[import_index].owned;
      read_data[IMPORT_SECTOR_LSB+:SECTOR_W] = import_q[import_index].sector;
    end else if (in_spec) begin
      read_data[SPEC_SEL_EN]     = spec_sel_q[spec_index].enable;
      read_data[SPEC_SEL_LAYER]  = spec_sel_q[spec_index].layer;
      read_data[SPEC_XTAL_W-1:0] = spec_sel_q[spec_index].crystal;
    end else if (in_counter) begin
      read_data      = counters[counter_index];
      addr_read_only = 1'b1;
    end else begin
      unique case (addr)
        REG_ID: begin
          read_data      = BRG_ID_VALUE;
          addr_read_only = 1'b1;
        end
        REG_CTRL:          read_data = APB_DATA_W'(ctrl_q);
        REG_STATUS: begin
          read_data      = status_word;
          addr_read_only = 1'b1;
        end
        REG_CMD:           read_data = '0;
        REG_IRQ_STATUS:    read_data = APB_DATA_W'(irq_status);
        REG_IRQ_MASK:      read_data = APB_DATA_W'(irq_mask_q);
        REG_SECTOR_ID: begin
          read_data       = APB_DATA_W'(sector_id_q);
          addr_idle_write = 1'b1;
        end
        REG_CG_CTRL: begin
          read_data[CG_ENABLE]               = cg_enable_q;
          read_data[CG_FORCE_LSB+:NUM_UNITS] = cg_force_q;
        end
        REG_TIME_PRESET_L: read_data = preset_low_q;
        REG_TIME_PRESET_H: read_data = APB_DATA_W'(preset_high_q);
        REG_TIME_NOW_L: begin
          read_data      = now[APB_DATA_W-1:0];
          addr_read_only = 1'b1;
        end
        REG_TIME_NOW_H: begin
          read_data      = APB_DATA_W'(now_high_q);
          addr_read_only = 1'b1;
        end
        REG_BASELINE_HOLD: read_data = APB_DATA_W'(baseline_hold_q);
        REG_PILEUP_STEP:   read_data = APB_DATA_W'(pileup_step_q);
        REG_PILEUP_LEN:    read_data = APB_DATA_W'(pileup_len_q);
        REG_FREEZE_MAX:    read_data = APB_DATA_W'(freeze_max_q);
        REG_BLOCK_KERNEL:  read_data = APB_DATA_W'(block_kernel_q);
        REG_E_LOW:         read_data = APB_DATA_W'(e_low_q);
        REG_E_HIGH:        read_data = APB_DATA_W'(e_high_q);
        REG_FLOOD_BLOCK:   read_data = APB_DATA_W'(flood_block_q);
        REG_SPEC_SHIFT:    read_data = APB_DATA_W'(spec_shift_q);
        REG_CD_BLOCK:      read_data = APB_DATA_W'(cd_block_q);
        REG_CD_LOG2:       read_data = APB_DATA_W'(cd_log2_q);
        REG_MATCH_OFFSET:  read_data = APB_DATA_W'(match_offset_q);
        REG_MATCH_TOL:     read_data = APB_DATA_W'(match_tol_q);
        REG_HIT_TIMEOUT:   read_data = APB_DATA_W'(hit_timeout_q);
        REG_SORT_LATENCY:  read_data = APB_DATA_W'(sort_latency_q);
        REG_WM_INTERVAL:   read_data = APB_DATA_W'(wm_interval_q);
        REG_STALE_LIMIT:   read_data = APB_DATA_W'(stale_limit_q);
        REG_WINDOW:        read_data = APB_DATA_W'(window_q);
        REG_FAN:           read_data = APB_DATA_W'(fan_q);
        REG_DELAY_OFFSET:  read_data = APB_DATA_W'(delay_offset_q);
        REG_LM_ESHIFT:     read_data = APB_DATA_W'(lm_eshift_q);
        REG_LT_LOG2:       read_data = APB_DATA_W'(lt_log2_q);
        REG_LM_TOF_SHIFT:  read_data = APB_DATA_W'(lm_tof_shift_q);
        REG_LM_TOF_SHORT:  read_data = APB_DATA_W'(lm_tof_short_q);
        REG_LM_E_DROP:     read_data = APB_DATA_W'(lm_e_drop_q);
        REG_LM_E_SHORT:    read_data = APB_DATA_W'(lm_e_short_q);
        REG_LM_E_BASE:     read_data = APB_DATA_W'(lm_e_base_q);
        REG_LM_FLUSH:      read_data = APB_DATA_W'(lm_flush_q);
        REG_WALK_CTRL: begin
          read_data       = APB_DATA_W'(walk_enable_q) << WALK_CTRL_EN;
          addr_idle_write = 1'b1;
        end
        REG_TAG_INTERVAL:  read_data = tag_interval_q;
        REG_SNAP_INTERVAL: read_data = snap_interval_q;
        REG_ICS_E_LOW:     read_data = APB_DATA_W'(ics_e_low_q);
        REG_ICS_WINDOW:    read_data = APB_DATA_W'(ics_window_q);
        REG_ICS_ADJ:       read_data = ics_adj_q[0];
        REG_ICS_ADJ + 4:   read_data = ics_adj_q[1];
        REG_VERSION: begin
          read_data      = BRG_VERSION_VALUE;
          addr_read_only = 1'b1;
        end
        REG_TBL_SEL:       read_data = APB_DATA_W'(tbl_sel_q);
        REG_TBL_ADDR:      read_data = APB_DATA_W'(tbl_addr_q);
        REG_TBL_DATA:      addr_tbl_data = 1'b1;
        default:           addr_mapped = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Bytes without a strobe keep the present value, which the read mux gives.
  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      byte_mask[lane*8+:8] = {8{write_strb[lane]}};
    end
  end

  assign merged = (read_data & ~byte_mask) | (write_data & byte_mask);

  always_comb begin
    cmd_request = '0;
    irq_clear   = '0;
    if (write_en && (addr == REG_CMD)) begin
      cmd_request = NUM_CMD'(write_data & byte_mask);
    end
    if (write_en && (addr == REG_IRQ_STATUS)) begin
      irq_clear = NUM_IRQ'(write_data & byte_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q          <= '0;
      sector_id_q     <= '0;
      walk_enable_q   <= 1'b0;
      cg_enable_q     <= RST_CG_CTRL[CG_ENABLE];
      cg_force_q      <= RST_CG_CTRL[CG_FORCE_LSB+:NUM_UNITS];
      irq_mask_q      <= '0;
      preset_low_q    <= '0;
      preset_high_q   <= '0;
      baseline_hold_q <= RST_BASELINE_HOLD[BASELINE_HOLD_W-1:0];
      pileup_step_q   <= RST_PILEUP_STEP[BLOCK_SUM_W-1:0];
      pileup_len_q    <= RST_PILEUP_LEN[PILEUP_LEN_W-1:0];
      freeze_max_q    <= RST_FREEZE_MAX[FREEZE_MAX_W-1:0];
      block_kernel_q  <= '0;
      e_low_q         <= '0;
      e_high_q        <= RST_E_HIGH[ENERGY_W-1:0];
      flood_block_q   <= '0;
      spec_shift_q    <= '0;
      cd_block_q      <= '0;
      cd_log2_q       <= RST_CD_LOG2[CD_LOG2_W-1:0];
      match_offset_q  <= '0;
      match_tol_q     <= RST_MATCH_TOL[MATCH_TOL_W-1:0];
      hit_timeout_q   <= RST_HIT_TIMEOUT[HIT_TIMEOUT_W-1:0];
      sort_latency_q  <= RST_SORT_LATENCY[SORT_LATENCY_W-1:0];
      wm_interval_q   <= RST_WM_INTERVAL[WM_INTERVAL_W-1:0];
      stale_limit_q   <= RST_STALE_LIMIT[STALE_LIMIT_W-1:0];
      window_q        <= RST_WINDOW[WINDOW_W-1:0];
      fan_q           <= RST_FAN[NUM_SECTORS-1:0];
      delay_offset_q  <= RST_DELAY_OFFSET[DELAY_W-1:0];
      lm_eshift_q     <= RST_LM_ESHIFT[LM_ESHIFT_W-1:0];
      lt_log2_q       <= RST_LT_LOG2[LT_LOG2_W-1:0];
      lm_tof_shift_q  <= '0;
      lm_tof_short_q  <= RST_LM_TOF_SHORT[PACK_TOF_SHORT_W-1:0];
      lm_e_drop_q     <= 1'b0;
      lm_e_short_q    <= RST_LM_E_SHORT[PACK_E_SHORT_W-1:0];
      lm_e_base_q     <= '0;
      lm_flush_q      <= RST_LM_FLUSH[PACK_FLUSH_W-1:0];
      tag_interval_q  <= '0;
      snap_interval_q <= '0;
      ics_e_low_q     <= '0;
      ics_window_q    <= RST_ICS_WINDOW[ICS_WINDOW_W-1:0];
      ics_adj_q       <= '0;
      tbl_sel_q       <= '0;
      tbl_addr_q      <= '0;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        trig_thresh_q[b]  <= RST_TRIG_THRESH[BLOCK_SUM_W-1:0];
        rearm_thresh_q[b] <= RST_REARM_THRESH[BLOCK_SUM_W-1:0];
      end
      import_q   <= '0;
      spec_sel_q <= '0;
    end else if (write_en) begin
      if (in_trig) begin
        trig_thresh_q[thresh_index] <= merged[BLOCK_SUM_W-1:0];
      end
      if (in_rearm) begin
        rearm_thresh_q[thresh_index] <= merged[BLOCK_SUM_W-1:0];
      end
      if (in_import) begin
        import_q[import_index].enable <= merged[IMPORT_EN];
        import_q[import_index].owned  <= merged[IMPORT_OWNED];
        import_q[import_index].sector <= merged[IMPORT_SECTOR_LSB+:SECTOR_W];
      end
      if (in_spec) begin
        spec_sel_q[spec_index].enable  <= merged[SPEC_SEL_EN];
        spec_sel_q[spec_index].layer   <= merged[SPEC_SEL_LAYER];
        spec_sel_q[spec_index].crystal <= merged[SPEC_XTAL_W-1:0];
      end
      unique case (addr)
        REG_CTRL:          ctrl_q <= merged[CTRL_W-1:0];
        REG_IRQ_MASK:      irq_mask_q <= merged[NUM_IRQ-1:0];
        REG_SECTOR_ID:     sector_id_q <= merged[SECTOR_W-1:0];
        REG_CG_CTRL: begin
          cg_enable_q <= merged[CG_ENABLE];
          cg_force_q  <= merged[CG_FORCE_LSB+:NUM_UNITS];
        end
        REG_TIME_PRESET_L: preset_low_q <= merged;
        REG_TIME_PRESET_H: preset_high_q <= merged[PRESET_H_W-1:0];
        REG_BASELINE_HOLD: baseline_hold_q <= merged[BASELINE_HOLD_W-1:0];
        REG_PILEUP_STEP:   pileup_step_q <= merged[BLOCK_SUM_W-1:0];
        REG_PILEUP_LEN:    pileup_len_q <= merged[PILEUP_LEN_W-1:0];
        REG_FREEZE_MAX:    freeze_max_q <= merged[FREEZE_MAX_W-1:0];
        REG_BLOCK_KERNEL:  block_kernel_q <= merged[KERNEL_MAP_W-1:0];
        REG_E_LOW:         e_low_q <= merged[ENERGY_W-1:0];
        REG_E_HIGH:        e_high_q <= merged[ENERGY_W-1:0];
        REG_FLOOD_BLOCK:   flood_block_q <= merged[BLOCK_W-1:0];
        REG_SPEC_SHIFT:    spec_shift_q <= merged[SPEC_SHIFT_W-1:0];
        REG_CD_BLOCK:      cd_block_q <= merged[BLOCK_W-1:0];
        REG_CD_LOG2:       cd_log2_q <= merged[CD_LOG2_W-1:0];
        REG_MATCH_OFFSET:  match_offset_q <= merged[MATCH_OFFSET_W-1:0];
        REG_MATCH_TOL:     match_tol_q <= merged[MATCH_TOL_W-1:0];
        REG_HIT_TIMEOUT:   hit_timeout_q <= merged[HIT_TIMEOUT_W-1:0];
        REG_SORT_LATENCY:  sort_latency_q <= merged[SORT_LATENCY_W-1:0];
        REG_WM_INTERVAL:   wm_interval_q <= merged[WM_INTERVAL_W-1:0];
        REG_STALE_LIMIT:   stale_limit_q <= merged[STALE_LIMIT_W-1:0];
        REG_WINDOW:        window_q <= merged[WINDOW_W-1:0];
        REG_FAN:           fan_q <= merged[NUM_SECTORS-1:0];
        REG_DELAY_OFFSET:  delay_offset_q <= merged[DELAY_W-1:0];
        REG_LM_ESHIFT:     lm_eshift_q <= merged[LM_ESHIFT_W-1:0];
        REG_LT_LOG2:       lt_log2_q <= merged[LT_LOG2_W-1:0];
        REG_LM_TOF_SHIFT:  lm_tof_shift_q <= merged[PACK_TOF_SHIFT_W-1:0];
        REG_LM_TOF_SHORT:  lm_tof_short_q <= merged[PACK_TOF_SHORT_W-1:0];
        REG_LM_E_DROP:     lm_e_drop_q <= merged[0];
        REG_LM_E_SHORT:    lm_e_short_q <= merged[PACK_E_SHORT_W-1:0];
        REG_LM_E_BASE:     lm_e_base_q <= merged[PACK_E_BASE_W-1:0];
        REG_LM_FLUSH:      lm_flush_q <= merged[PACK_FLUSH_W-1:0];
        REG_WALK_CTRL:     walk_enable_q <= merged[WALK_CTRL_EN];
        REG_TAG_INTERVAL:  tag_interval_q <= merged;
        REG_SNAP_INTERVAL: snap_interval_q <= merged;
        REG_ICS_E_LOW:     ics_e_low_q <= merged[ENERGY_W-1:0];
        REG_ICS_WINDOW:    ics_window_q <= merged[ICS_WINDOW_W-1:0];
        REG_ICS_ADJ:       ics_adj_q[0] <= merged;
        REG_ICS_ADJ + 4:   ics_adj_q[1] <= merged;
        REG_TBL_SEL:       tbl_sel_q <= merged[TBL_SEL_W-1:0];
        REG_TBL_ADDR:      tbl_addr_q <= merged[TBL_ADDR_W-1:0];
        default: begin
        end
      endcase
    end else if (tbl_advance) begin
      tbl_addr_q <= tbl_addr_q + 1'b1;
    end
  end

  // TIME_NOW_H returns the high part taken with the last TIME_NOW_L read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_high_q <= '0;
    end else if (read_capture && (addr == REG_TIME_NOW_L)) begin
      now_high_q <= now[COARSE_W-1:APB_DATA_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg.run               = ctrl_q[CTRL_RUN];
    cfg.reject_both       = ctrl_q[CTRL_REJECT_BOTH];
    cfg.flood_window_only = ctrl_q[CTRL_FLOOD_WINDOW_ONLY];
    cfg.cd_mode           = ctrl_q[CTRL_CD_MODE];
    cfg.delayed_enable    = ctrl_q[CTRL_DELAYED_EN];
    cfg.tag_enable        = ctrl_q[CTRL_TAG_EN];
    cfg.snap_periodic     = ctrl_q[CTRL_SNAP_PERIODIC];
    cfg.gate_rise         = ctrl_q[CTRL_GATE_RISE];
    cfg.gate_fall         = ctrl_q[CTRL_GATE_FALL];
    cfg.lm_doi            = ctrl_q[CTRL_LM_DOI];
    cfg.ics_enable        = ctrl_q[CTRL_ICS_EN];
    cfg.lt_enable         = ctrl_q[CTRL_LT_EN];
    cfg.lm_compress       = ctrl_q[CTRL_LM_COMPRESS];
    cfg.rs_enable         = ctrl_q[CTRL_RS_EN];
    cfg.sector_id         = sector_id_q;
    cfg.walk_enable       = walk_enable_q;
    cfg.trig_thresh       = trig_thresh_q;
    cfg.rearm_thresh      = rearm_thresh_q;
    cfg.baseline_hold     = baseline_hold_q;
    cfg.pileup_step       = pileup_step_q;
    cfg.freeze_max        = freeze_max_q;
    cfg.pileup_len        = pileup_len_q;
    cfg.block_kernel      = block_kernel_q;
    cfg.e_low             = e_low_q;
    cfg.e_high            = e_high_q;
    cfg.flood_block       = flood_block_q;
    cfg.spec_shift        = spec_shift_q;
    cfg.spec_sel          = spec_sel_q;
    cfg.cd_block          = cd_block_q;
    cfg.cd_log2           = cd_log2_q;
    cfg.match_offset      = match_offset_q;
    cfg.match_tol         = match_tol_q;
    cfg.hit_timeout       = hit_timeout_q;
    cfg.sort_latency      = sort_latency_q;
    cfg.wm_interval       = wm_interval_q;
    cfg.stale_limit       = stale_limit_q;
    cfg.ics_e_low         = ics_e_low_q;
    cfg.ics_window        = ics_window_q;
    cfg.ics_adj           = ics_adj_q;
    cfg.imports           = import_q;
    cfg.window            = window_q;
    cfg.fan               = fan_q;
    cfg.delay_offset      = delay_offset_q;
    cfg.lm_eshift         = lm_eshift_q;
    cfg.tag_interval      = tag_interval_q;
    cfg.snap_interval     = snap_interval_q;
    cfg.lt_log2           = lt_log2_q;
    cfg.lm_tof_shift      = lm_tof_shift_q;
    cfg.lm_tof_short      = lm_tof_short_q;
    cfg.lm_e_drop         = lm_e_drop_q;
    cfg.lm_e_short        = lm_e_short_q;
    cfg.lm_e_base         = lm_e_base_q;
    cfg.lm_flush          = lm_flush_q;
  end

  assign irq_mask    = irq_mask_q;
  assign cg_enable   = cg_enable_q;
  assign cg_force    = cg_force_q;
  assign time_preset = {preset_high_q, preset_low_q};
  assign tbl_sel     = tbl_sel_q;
  assign tbl_addr    = tbl_addr_q;

endmodule
