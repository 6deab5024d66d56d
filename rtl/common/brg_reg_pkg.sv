// =============================================================================
// brg_reg_pkg.sv : APB register map of Baringo-CP
// =============================================================================

package brg_reg_pkg;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int APB_PROT_W = 3;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  localparam logic [APB_DATA_W-1:0] BRG_ID_VALUE      = 'h4252_4701;
  localparam logic [APB_DATA_W-1:0] BRG_VERSION_VALUE = 'h0000_0108;

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_ID            = 'h0000;
  localparam reg_addr_t REG_CTRL          = 'h0004;
  localparam reg_addr_t REG_STATUS        = 'h0008;
  localparam reg_addr_t REG_CMD           = 'h000C;
  localparam reg_addr_t REG_IRQ_STATUS    = 'h0010;
  localparam reg_addr_t REG_IRQ_MASK      = 'h0014;
  localparam reg_addr_t REG_SECTOR_ID     = 'h0018;
  localparam reg_addr_t REG_CG_CTRL       = 'h001C;
  localparam reg_addr_t REG_TIME_PRESET_L = 'h0020;
  localparam reg_addr_t REG_TIME_PRESET_H = 'h0024;
  localparam reg_addr_t REG_TIME_NOW_L    = 'h0028;
  localparam reg_addr_t REG_TIME_NOW_H    = 'h002C;
  localparam reg_addr_t REG_BASELINE_HOLD = 'h0030;
  localparam reg_addr_t REG_PILEUP_STEP   = 'h0034;
  localparam reg_addr_t REG_PILEUP_LEN    = 'h0038;
  localparam reg_addr_t REG_FREEZE_MAX    = 'h003C;
  localparam reg_addr_t REG_BLOCK_KERNEL  = 'h0040;
  localparam reg_addr_t REG_E_LOW         = 'h0044;
  localparam reg_addr_t REG_E_HIGH        = 'h0048;
  localparam reg_addr_t REG_FLOOD_BLOCK   = 'h004C;
  localparam reg_addr_t REG_SPEC_SHIFT    = 'h0050;
  localparam reg_addr_t REG_CD_BLOCK      = 'h0054;
  localparam reg_addr_t REG_CD_LOG2       = 'h0058;
  localparam reg_addr_t REG_MATCH_OFFSET  = 'h005C;
  localparam reg_addr_t REG_MATCH_TOL     = 'h0060;
  localparam reg_addr_t REG_HIT_TIMEOUT   = 'h0064;
  localparam reg_addr_t REG_SORT_LATENCY  = 'h0068;
  localparam reg_addr_t REG_WM_INTERVAL   = 'h006C;
  localparam reg_addr_t REG_STALE_LIMIT   = 'h0070;
  localparam reg_addr_t REG_WINDOW        = 'h0074;
  localparam reg_addr_t REG_FAN           = 'h0078;
  localparam reg_addr_t REG_DELAY_OFFSET  = 'h007C;
  localparam reg_addr_t REG_LM_ESHIFT     = 'h0080;
  localparam reg_addr_t REG_TAG_INTERVAL  = 'h0084;
  localparam reg_addr_t REG_SNAP_INTERVAL = 'h0088;
  localparam reg_addr_t REG_VERSION       = 'h008C;
  localparam reg_addr_t REG_ICS_E_LOW     = 'h0090;
  localparam reg_addr_t REG_ICS_WINDOW    = 'h0094;
  localparam reg_addr_t REG_ICS_ADJ       = 'h0098;
  localparam reg_addr_t REG_TRIG_THRESH   = 'h00A0;
  localparam reg_addr_t REG_REARM_THRESH  = 'h00C0;
  localparam reg_addr_t REG_IMPORT_CFG    = 'h00E0;
  localparam reg_addr_t REG_TBL_SEL       = 'h0100;
  localparam reg_addr_t REG_TBL_ADDR      = 'h0104;
  localparam reg_addr_t REG_TBL_DATA      = 'h0108;
  localparam reg_addr_t REG_LT_LOG2       = 'h010C;
  localparam reg_addr_t REG_LM_TOF_SHIFT  = 'h0110;
  localparam reg_addr_t REG_LM_TOF_SHORT  = 'h0114;
  localparam reg_addr_t REG_LM_E_DROP     = 'h0118;
  localparam reg_addr_t REG_LM_E_SHORT    = 'h011C;
  localparam reg_addr_t REG_LM_E_BASE     = 'h0120;
  localparam reg_addr_t REG_LM_FLUSH      = 'h0124;
  localparam reg_addr_t REG_WALK_CTRL     = 'h0128;
  localparam reg_addr_t REG_SPEC_SEL      = 'h0180;
  localparam reg_addr_t REG_COUNTER       = 'h0200;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  // CTRL
  localparam int CTRL_RUN               = 0;
  localparam int CTRL_REJECT_BOTH       = 1;
  localparam int CTRL_FLOOD_WINDOW_ONLY = 2;
  localparam int CTRL_CD_MODE           = 3;
  localparam int CTRL_DELAYED_EN        = 4;
  localparam int CTRL_TAG_EN            = 5;
  localparam int CTRL_SNAP_PERIODIC     = 6;
  localparam int CTRL_GATE_RISE         = 7;
  localparam int CTRL_GATE_FALL         = 8;
  localparam int CTRL_LM_DOI            = 9;
  localparam int CTRL_ICS_EN            = 10;
  localparam int CTRL_LT_EN             = 11;
  localparam int CTRL_LM_COMPRESS       = 12;
  localparam int CTRL_RS_EN             = 13;

  // WALK_CTRL
  localparam int WALK_CTRL_EN           = 0;

  // STATUS
  localparam int STATUS_IDLE            = 0;
  localparam int STATUS_CD_DONE         = 1;
  localparam int STATUS_SNAP_BUSY       = 2;
  localparam int STATUS_IMPORT_STALE    = 8;
  localparam int STATUS_UNIT_IDLE       = 16;

  // CMD, write one to act
  localparam int CMD_TIME_LOAD          = 0;
  localparam int CMD_SNAPSHOT           = 1;
  localparam int CMD_FLOOD_CLEAR        = 2;
  localparam int CMD_SPEC_CLEAR         = 3;
  localparam int CMD_CD_BUILD           = 4;
  localparam int CMD_CD_CLEAR           = 5;
  localparam int CMD_CNT_CLEAR          = 6;

  // IRQ_STATUS and IRQ_MASK
  localparam int IRQ_TIME_IGNORED       = 0;
  localparam int IRQ_CMD_IGNORED        = 1;
  localparam int IRQ_CD_DONE            = 2;
  localparam int IRQ_IMPORT_STALE       = 3;
  localparam int IRQ_LM_DROP            = 4;
  localparam int IRQ_QUEUE_OVF          = 5;
  localparam int IRQ_SORT_LATE          = 6;
  localparam int IRQ_IMPORT_ORDER       = 7;
  localparam int IRQ_STROBE_ERR         = 8;
  localparam int NUM_IRQ                = 9;

  // CG_CTRL
  localparam int CG_ENABLE              = 0;
  localparam int CG_FORCE_LSB           = 16;

  // VERSION
  localparam int VERSION_MINOR_LSB      = 0;
  localparam int VERSION_MAJOR_LSB      = 8;

  // IMPORT_CFG
  localparam int IMPORT_EN              = 0;
  localparam int IMPORT_OWNED           = 1;
  localparam int IMPORT_SECTOR_LSB      = 4;

  // SPEC_SEL
  localparam int SPEC_SEL_LAYER         = 11;
  localparam int SPEC_SEL_EN            = 16;

  // descriptor word 0 of a kernel slot
  localparam int DESC_TYPE_LSB          = 0;
  localparam int DESC_LEN_LSB           = 2;
  localparam int DESC_OFFSET_LSB        = 7;
  localparam int DESC_NOUT_LSB          = 13;
  localparam int DESC_SHIFT_LSB         = 16;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] RST_CG_CTRL       = 'h0000_0001;
  localparam logic [APB_DATA_W-1:0] RST_BASELINE_HOLD = 'd8;
  localparam logic [APB_DATA_W-1:0] RST_PILEUP_STEP   = 'd400;
  localparam logic [APB_DATA_W-1:0] RST_PILEUP_LEN    = 'd32;
  localparam logic [APB_DATA_W-1:0] RST_FREEZE_MAX    = 'd1024;
  localparam logic [APB_DATA_W-1:0] RST_E_HIGH        = 'h0000_FFFF;
  localparam logic [APB_DATA_W-1:0] RST_CD_LOG2       = 'd16;
  localparam logic [APB_DATA_W-1:0] RST_MATCH_TOL     = 'd8;
  localparam logic [APB_DATA_W-1:0] RST_HIT_TIMEOUT   = 'd2048;
  localparam logic [APB_DATA_W-1:0] RST_SORT_LATENCY  = 'd1024;
  localparam logic [APB_DATA_W-1:0] RST_WM_INTERVAL   = 'd256;
  localparam logic [APB_DATA_W-1:0] RST_STALE_LIMIT   = 'd1024;
  localparam logic [APB_DATA_W-1:0] RST_ICS_WINDOW    = 'd1;
  localparam logic [APB_DATA_W-1:0] RST_WINDOW        = 'd4;
  localparam logic [APB_DATA_W-1:0] RST_FAN           = 'h0000_FFFE;
  localparam logic [APB_DATA_W-1:0] RST_DELAY_OFFSET  = 'd512;
  localparam logic [APB_DATA_W-1:0] RST_LM_ESHIFT     = 'd8;
  localparam logic [APB_DATA_W-1:0] RST_TRIG_THRESH   = 'd200;
  localparam logic [APB_DATA_W-1:0] RST_REARM_THRESH  = 'd100;
  localparam logic [APB_DATA_W-1:0] RST_LT_LOG2       = 'd24;
  localparam logic [APB_DATA_W-1:0] RST_LM_TOF_SHORT  = 'd12;
  localparam logic [APB_DATA_W-1:0] RST_LM_E_SHORT    = 'd7;
  localparam logic [APB_DATA_W-1:0] RST_LM_FLUSH      = 'd512;

endpackage
