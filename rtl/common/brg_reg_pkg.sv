// =============================================================================
// brg_reg_pkg.sv : APB register map of Baringo-CP
// =============================================================================

package brg_reg_pkg;

  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  localparam logic [31:0] BRG_ID_VALUE      = 32'h4252_4701;
  localparam logic [31:0] BRG_VERSION_VALUE = 32'h0000_0107;

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_ID            = 16'h0000;
  localparam reg_addr_t REG_CTRL          = 16'h0004;
  localparam reg_addr_t REG_STATUS        = 16'h0008;
  localparam reg_addr_t REG_CMD           = 16'h000C;
  localparam reg_addr_t REG_IRQ_STATUS    = 16'h0010;
  localparam reg_addr_t REG_IRQ_MASK      = 16'h0014;
  localparam reg_addr_t REG_SECTOR_ID     = 16'h0018;
  localparam reg_addr_t REG_CG_CTRL       = 16'h001C;
  localparam reg_addr_t REG_TIME_PRESET_L = 16'h0020;
  localparam reg_addr_t REG_TIME_PRESET_H = 16'h0024;
  localparam reg_addr_t REG_TIME_NOW_L    = 16'h0028;
  localparam reg_addr_t REG_TIME_NOW_H    = 16'h002C;
  localparam reg_addr_t REG_BASELINE_HOLD = 16'h0030;
  localparam reg_addr_t REG_PILEUP_STEP   = 16'h0034;
  localparam reg_addr_t REG_PILEUP_LEN    = 16'h0038;
  localparam reg_addr_t REG_FREEZE_MAX    = 16'h003C;
  localparam reg_addr_t REG_BLOCK_KERNEL  = 16'h0040;
  localparam reg_addr_t REG_E_LOW         = 16'h0044;
  localparam reg_addr_t REG_E_HIGH        = 16'h0048;
  localparam reg_addr_t REG_FLOOD_BLOCK   = 16'h004C;
  localparam reg_addr_t REG_SPEC_SHIFT    = 16'h0050;
  localparam reg_addr_t REG_CD_BLOCK      = 16'h0054;
  localparam reg_addr_t REG_CD_LOG2       = 16'h0058;
  localparam reg_addr_t REG_MATCH_OFFSET  = 16'h005C;
  localparam reg_addr_t REG_MATCH_TOL     = 16'h0060;
  localparam reg_addr_t REG_HIT_TIMEOUT   = 16'h0064;
  localparam reg_addr_t REG_SORT_LATENCY  = 16'h0068;
  localparam reg_addr_t REG_WM_INTERVAL   = 16'h006C;
  localparam reg_addr_t REG_STALE_LIMIT   = 16'h0070;
  localparam reg_addr_t REG_WINDOW        = 16'h0074;
  localparam reg_addr_t REG_FAN           = 16'h0078;
  localparam reg_addr_t REG_DELAY_OFFSET  = 16'h007C;
  localparam reg_addr_t REG_LM_ESHIFT     = 16'h0080;
  localparam reg_addr_t REG_TAG_INTERVAL  = 16'h0084;
  localparam reg_addr_t REG_SNAP_INTERVAL = 16'h0088;
  localparam reg_addr_t REG_VERSION       = 16'h008C;
  localparam reg_addr_t REG_ICS_E_LOW     = 16'h0090;
  localparam reg_addr_t REG_ICS_WINDOW    = 16'h0094;
  localparam reg_addr_t REG_ICS_ADJ       = 16'h0098;
  localparam reg_addr_t REG_TRIG_THRESH   = 16'h00A0;
  localparam reg_addr_t REG_REARM_THRESH  = 16'h00C0;
  localparam reg_addr_t REG_IMPORT_CFG    = 16'h00E0;
  localparam reg_addr_t REG_TBL_SEL       = 16'h0100;
  localparam reg_addr_t REG_TBL_ADDR      = 16'h0104;
  localparam reg_addr_t REG_TBL_DATA      = 16'h0108;
  localparam reg_addr_t REG_LT_LOG2       = 16'h010C;
  localparam reg_addr_t REG_LM_TOF_SHIFT  = 16'h0110;
  localparam reg_addr_t REG_LM_TOF_SHORT  = 16'h0114;
  localparam reg_addr_t REG_LM_E_DROP     = 16'h0118;
  localparam reg_addr_t REG_LM_E_SHORT    = 16'h011C;
  localparam reg_addr_t REG_LM_E_BASE     = 16'h0120;
  localparam reg_addr_t REG_LM_FLUSH      = 16'h0124;
  localparam reg_addr_t REG_WALK_CTRL     = 16'h0128;
  localparam reg_addr_t REG_SPEC_SEL      = 16'h0180;
  localparam reg_addr_t REG_COUNTER       = 16'h0200;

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
  localparam logic [31:0] RST_CG_CTRL       = 32'h0000_0001;
  localparam logic [31:0] RST_BASELINE_HOLD = 32'd8;
  localparam logic [31:0] RST_PILEUP_STEP   = 32'd400;
  localparam logic [31:0] RST_PILEUP_LEN    = 32'd32;
  localparam logic [31:0] RST_FREEZE_MAX    = 32'd1024;
  localparam logic [31:0] RST_E_HIGH        = 32'h0000_FFFF;
  localparam logic [31:0] RST_CD_LOG2       = 32'd16;
  localparam logic [31:0] RST_MATCH_TOL     = 32'd8;
  localparam logic [31:0] RST_HIT_TIMEOUT   = 32'd2048;
  localparam logic [31:0] RST_SORT_LATENCY  = 32'd1024;
  localparam logic [31:0] RST_WM_INTERVAL   = 32'd256;
  localparam logic [31:0] RST_STALE_LIMIT   = 32'd1024;
  localparam logic [31:0] RST_ICS_WINDOW    = 32'd1;
  localparam logic [31:0] RST_WINDOW        = 32'd4;
  localparam logic [31:0] RST_FAN           = 32'h0000_FFFE;
  localparam logic [31:0] RST_DELAY_OFFSET  = 32'd512;
  localparam logic [31:0] RST_LM_ESHIFT     = 32'd8;
  localparam logic [31:0] RST_TRIG_THRESH   = 32'd200;
  localparam logic [31:0] RST_REARM_THRESH  = 32'd100;
  localparam logic [31:0] RST_LT_LOG2       = 32'd24;
  localparam logic [31:0] RST_LM_TOF_SHORT  = 32'd12;
  localparam logic [31:0] RST_LM_E_SHORT    = 32'd7;
  localparam logic [31:0] RST_LM_FLUSH      = 32'd512;

endpackage
