// =============================================================================
// brg_pkg.sv : widths, formats and types of Baringo-CP
// =============================================================================

package brg_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int NUM_BLOCKS     = 8;
  localparam int NUM_CHANNELS   = 4;
  localparam int NUM_LANES      = NUM_BLOCKS * NUM_CHANNELS;
  localparam int BLOCK_W        = 3;
  localparam int CHANNEL_W      = 2;
  localparam int XTAL_W         = 8;
  localparam int SECTOR_W       = 4;
  localparam int CRYSTAL_W      = SECTOR_W + BLOCK_W + XTAL_W;
  localparam int LOCAL_XTAL_W   = BLOCK_W + XTAL_W;
  localparam int NUM_LAYERS     = 2;
  localparam int LAYER_W        = 1;
  localparam int LAYER_XTAL_W   = LAYER_W + LOCAL_XTAL_W;
  localparam int NUM_SECTORS    = 16;
  localparam int NUM_UNITS      = 12;

  // ---------------------------------------------------------------------------
  // ADC lanes, baselines and the sample store
  // ---------------------------------------------------------------------------
  localparam int ADC_W          = 12;
  localparam int SAMPLE_W       = 12;
  localparam int STORE_WORD_W   = NUM_CHANNELS * SAMPLE_W;
  localparam int BASE_FRAC_W    = 4;
  localparam int BASELINE_W     = ADC_W + BASE_FRAC_W;
  localparam int BLOCK_SUM_W    = 16;
  localparam int SAMPLE_IDX_W   = 16;
  localparam int STORE_DEPTH    = 512;
  localparam int BANK_DEPTH     = 256;
  localparam int BANK_ADDR_W    = 8;
  localparam int STROBE_PERIOD  = 4;

  // ---------------------------------------------------------------------------
  // Pulse engine
  // ---------------------------------------------------------------------------
  localparam int TRIG_QUEUE_DEPTH = 16;
  localparam int KERNEL_SLOTS   = 16;
  localparam int SLOT_W         = 4;
  localparam int MAX_TAPS       = 32;
  localparam int TAP_W          = 5;
  localparam int COEF_W         = 16;
  localparam int PRE_W          = 13;
  localparam int ACC_W          = 36;
  localparam int SUMH_W         = 22;
  localparam int OFFSET_W       = 6;
  localparam int SHIFT_W        = 5;
  localparam int LANE_E_W       = 16;
  localparam int PILEUP_LEN_W   = 8;
  localparam int KERNEL_TYPE_W  = 2;
  localparam int NOUT_W         = 2;

  typedef enum logic [KERNEL_TYPE_W-1:0] {
    KERNEL_GENERAL       = KERNEL_TYPE_W'(0),
    KERNEL_SYMMETRIC     = KERNEL_TYPE_W'(1),
    KERNEL_ANTISYMMETRIC = KERNEL_TYPE_W'(2)
  } kernel_type_e;

  // output count code: 0 -> 1, 1 -> 2, 2 -> 4
  typedef enum logic [NOUT_W-1:0] {
    NOUT_1 = NOUT_W'(0),
    NOUT_2 = NOUT_W'(1),
    NOUT_4 = NOUT_W'(2)
  } nout_e;

  typedef struct packed {
    logic signed [SUMH_W-1:0] sumh;
    logic [SHIFT_W-1:0]       shift;
    nout_e                    nout;
    logic [OFFSET_W-1:0]      offset;
    logic [TAP_W-1:0]         len_m1;
    kernel_type_e             ktype;
  } kernel_desc_t;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------
  localparam int COARSE_W       = 44;
  localparam int FRAC_W         = 12;
  localparam int TIME_W         = COARSE_W + FRAC_W;
  localparam int HIT_COARSE_W   = 22;
  localparam int FINE_CODE_W    = 7;
  localparam int TDC_WORD_W     = BLOCK_W + FINE_CODE_W + HIT_COARSE_W;
  // FINE entries in 1/65536 of a period; a hit carries its 16-bit fraction
  // and brg_match rounds the timestamp once to FRAC_W bits (section 8.6.1)
  localparam int FINE_W         = 16;
  localparam int FINE_EXTRA_W   = FINE_W - FRAC_W;
  localparam int HIT_TIME_W     = COARSE_W + FINE_W;
  localparam int SKEW_W         = 16;
  localparam int TOF_W          = 16;

  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [TIME_W-1:0]   time_t;

  // ---------------------------------------------------------------------------
  // Anger arithmetic and energy
  // ---------------------------------------------------------------------------
  localparam int ANGER_SUM_W    = 18;
  localparam int MAP_BIN_W      = 6;
  localparam int MAP_BINS       = 64;
  localparam int MAP_ENTRY_W    = LAYER_W + XTAL_W;
  localparam int GAIN_W         = 16;
  localparam int GAIN_FRAC_W    = 14;
  localparam int ENERGY_W       = 16;
  localparam int RECIP_SEED_W   = 8;
  localparam int HIST_BIN_W     = 16;
  localparam int SPEC_SELECTS   = 32;
  localparam int SPEC_BINS      = 128;
  localparam int CD_BINS        = 128;
  localparam int CD_COUNT_W     = 24;
  // bits kept below each lane's floor, and their sum over the four lanes
  localparam int LANE_FRAC_W    = 8;
  localparam int FRAC_SUM_W     = LANE_FRAC_W + 2;
  // walk sum S256 = 256 S + fraction sum + 2 (section 8.6.1)
  localparam int WALK_S_W       = ANGER_SUM_W + LANE_FRAC_W;

  // ---------------------------------------------------------------------------
  // Time-walk correction (section 8.6.1 of the specification)
  // ---------------------------------------------------------------------------
  // a descriptor (WALK_BASE, WALK_SHIFT) and 16 segment words per block; a
  // segment word holds W [15:0] and D [31:16], both in the SKEW format
  localparam int WALK_BASE_W        = ANGER_SUM_W;
  localparam int WALK_SHIFT_W       = 4;
  localparam int WALK_SEGS          = 16;
  localparam int WALK_SEG_W         = 4;
  localparam int WALK_VALUE_W       = SKEW_W;
  localparam int WALK_WORD_W        = 2 * WALK_VALUE_W;
  localparam int WALK_W_LSB         = 0;
  localparam int WALK_D_LSB         = WALK_VALUE_W;
  // offset within a segment in 1/256 of a unit of S, 0 to 2^23 - 1
  localparam int WALK_POS_W         = 2 ** WALK_SHIFT_W - 1 + LANE_FRAC_W;
  // descriptor word: WALK_BASE [17:0], WALK_SHIFT [27:24]
  localparam int WALK_BASE_LSB      = 0;
  localparam int WALK_SHIFT_LSB     = 24;
  // u = S256 - 256 WALK_BASE, signed
  localparam int WALK_U_W           = WALK_S_W + 1;
  // D * f, signed
  localparam int WALK_PRODUCT_W     = WALK_VALUE_W + WALK_POS_W;
  // WALK16, the correction in sixteenths of an LSB, saturated to 20 bits
  localparam int WALK16_W           = WALK_VALUE_W + FINE_EXTRA_W;
  // 16 SKEW + WALK16, signed
  localparam int WALK_CORR_W        = WALK16_W + 1;

  // ---------------------------------------------------------------------------
  // Links and list mode
  // ---------------------------------------------------------------------------
  localparam int NUM_IMPORTS    = 8;
  localparam int MERGE_INPUTS   = NUM_IMPORTS + 1;
  localparam int ORIGIN_W       = 4;
  localparam int LINK_W         = 128;
  localparam int LM_W           = 64;
  localparam int LM_ENERGY_W    = 8;
  localparam int WINDOW_W       = 5;
  localparam int DELAY_W        = 10;
  localparam int ICS_WINDOW_W   = 3;
  localparam int GROUP_SIZE     = 16;
  localparam int LINK_TYPE_W    = 2;
  localparam int LM_KIND_W      = 2;
  localparam int TAG_SUBTYPE_W  = 4;

  // link beat type [127:126]
  localparam logic [LINK_TYPE_W-1:0] LINK_SINGLE    = LINK_TYPE_W'(1);
  localparam logic [LINK_TYPE_W-1:0] LINK_WATERMARK = LINK_TYPE_W'(2);

  // link beat fields
  localparam int LINK_TYPE_LSB    = 126;
  localparam int LINK_SECTOR_LSB  = 120;
  localparam int LINK_LAYER_BIT   = 87;
  localparam int LINK_ENERGY_LSB  = 71;
  localparam int LINK_CRYSTAL_LSB = 56;
  localparam int LINK_TIME_LSB    = 0;

  // list-mode kind [63:62]
  localparam logic [LM_KIND_W-1:0] LM_PROMPT   = LM_KIND_W'(0);
  localparam logic [LM_KIND_W-1:0] LM_DELAYED  = LM_KIND_W'(1);
  localparam logic [LM_KIND_W-1:0] LM_TAG      = LM_KIND_W'(2);
  localparam logic [LM_KIND_W-1:0] LM_SNAPSHOT = LM_KIND_W'(3);

  // tag subtype [61:58]
  localparam int TAG_SUBTYPE_LSB = LM_W - LM_KIND_W - TAG_SUBTYPE_W;

  localparam logic [TAG_SUBTYPE_W-1:0] TAG_TIME    = TAG_SUBTYPE_W'(0);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_GATE    = TAG_SUBTYPE_W'(1);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_DROP    = TAG_SUBTYPE_W'(2);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_FRAME   = TAG_SUBTYPE_W'(3);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_DEAD    = TAG_SUBTYPE_W'(4);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_PAIR    = TAG_SUBTYPE_W'(5);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_FORMAT  = TAG_SUBTYPE_W'(6);
  localparam logic [TAG_SUBTYPE_W-1:0] TAG_RANDOMS = TAG_SUBTYPE_W'(7);

  // Live-time words are tags with a subtype below 8, so their kind and top
  // subtype bit are fixed and brg_live_sweep and brg_lm hold only the rest.
  localparam int                               LIVE_SUBTYPE_W   = TAG_SUBTYPE_W - 1;
  localparam int                               LIVE_WORD_HELD_W = TAG_SUBTYPE_LSB + LIVE_SUBTYPE_W;
  localparam logic [LM_W-LIVE_WORD_HELD_W-1:0] LIVE_WORD_TOP    = {LM_TAG, 1'b0};

  // time tag and format word bits: words that follow use the layer format,
  // and coincidences that follow are packed
  localparam int TAG_FORMAT_BIT      = 56;
  localparam int TAG_PACKED_BIT      = 55;

  // layer bits of a coincidence word in the layer format
  localparam int LM_LAYER_A_BIT      = 15;
  localparam int LM_LAYER_B_BIT      = 7;
  localparam int LM_DOI_ENERGY_W     = LM_ENERGY_W - 1;

  // ---------------------------------------------------------------------------
  // List-mode compression
  // ---------------------------------------------------------------------------
  localparam int PACK_PAYLOAD_W     = 61;
  localparam int PACK_START_BIT     = 61;
  localparam int PACK_RECORD_MAX    = 63;
  localparam int PACK_TOF_SHIFT_W   = 3;
  localparam int PACK_TOF_SHORT_W   = 4;
  localparam int PACK_TOF_SHORT_MIN = 4;
  localparam int PACK_E_SHORT_W     = 3;
  localparam int PACK_E_SHORT_MIN   = 1;
  localparam int PACK_E_BASE_W      = 8;
  localparam int PACK_FLUSH_W       = 16;
  localparam int PACK_KIND_W        = 2;

  // format word fields
  localparam int FMT_SECTOR_LSB     = 48;
  localparam int FMT_ESHIFT_LSB     = 44;
  localparam int FMT_TOF_SHIFT_LSB  = 40;
  localparam int FMT_TOF_SHORT_LSB  = 36;
  localparam int FMT_E_DROP_BIT     = 32;
  localparam int FMT_E_SHORT_LSB    = 28;
  localparam int FMT_E_BASE_LSB     = 20;
  localparam int FMT_FLUSH_LSB      = 0;
  localparam int FMT_WALK_BIT       = 54;

  // ---------------------------------------------------------------------------
  // Live time
  // ---------------------------------------------------------------------------
  localparam int LT_LOG2_W          = 5;
  localparam int LT_LOG2_MIN        = 18;
  localparam int LT_LOG2_MAX        = 30;
  localparam int LT_COUNT_W         = 19;
  localparam int LT_DEAD_W          = 29;
  localparam int LT_SPAN_W          = 31;
  localparam int LT_WORDS           = NUM_BLOCKS * 256;
  localparam int LT_WORD_W          = 39;
  localparam int LT_GROUP_WORDS     = 32;
  localparam int LT_GROUPS          = LT_WORDS / LT_GROUP_WORDS;
  localparam int LT_PAIR_W          = LOCAL_XTAL_W - 1;
  localparam int LT_PAIR_COUNT_W    = LT_PAIR_W + 1;
  localparam int LT_FIFO_DEPTH      = 4;
  localparam int LT_DEADLINE_MARGIN = 8192;
  localparam int DEAD_AMOUNT_W      = PILEUP_LEN_W - 1;

  // fields of the live-time tags, all with the frame number mod 4 on top
  localparam int LT_FRAME_LSB       = 56;
  localparam int LT_FRAME_W         = 2;
  localparam int LT_TRAILER_BIT     = 55;
  localparam int LT_OPEN_BIT        = 54;
  localparam int LT_STOP_BIT        = 53;
  localparam int LT_LOG2_LSB        = 48;
  localparam int LT_SATURATED_BIT   = 54;
  localparam int LT_LOST_LSB        = 43;
  localparam int LT_WRITTEN_LSB     = 32;
  localparam int LT_BLOCK_LSB       = 32;
  localparam int LT_PAIR_LSB        = 38;
  localparam int LT_ODD_LSB         = 19;
  localparam int LT_WINDOW_LSB      = 44;
  localparam int LT_WINDOW_W        = 4;

  // singles-rate randoms: counts per parity, estimate and randoms trailer fields
  localparam int IMPORT_W           = 3;
  localparam int RS_COUNT_W         = 27;
  localparam int RS_COUNTS          = NUM_BLOCKS + NUM_IMPORTS * NUM_BLOCKS;
  localparam int RS_WORDS_MAX       = NUM_BLOCKS * NUM_IMPORTS * NUM_BLOCKS;
  localparam int RS_WORD_COUNT_W    = 11;
  localparam int RS_MANT_W          = 32;
  localparam int RS_EXP_W           = 8;
  localparam int RS_END_BIT         = 55;
  localparam int RS_SATURATED_BIT   = 54;
  localparam int RS_BLOCK_LSB       = 51;
  localparam int RS_IMPORT_LSB      = 48;
  localparam int RS_REMOTE_LSB      = 45;
  localparam int RS_EXP_LSB         = 32;
  localparam int RS_LOST_LSB        = 43;
  localparam int RS_WRITTEN_LSB     = 32;

  // one estimate of the randoms between local block and import block
  typedef struct packed {
    logic                        saturated;
    logic [BLOCK_W-1:0]          block;
    logic [IMPORT_W-1:0]         import_index;
    logic [BLOCK_W-1:0]          remote;
    logic signed [RS_EXP_W-1:0]  exponent;
    logic [RS_MANT_W-1:0]        mantissa;
  } rs_estimate_t;

  // ---------------------------------------------------------------------------
  // Records between units
  // ---------------------------------------------------------------------------
  localparam int EV_STATUS_W = 2;

  typedef enum logic [EV_STATUS_W-1:0] {
    EV_OK      = EV_STATUS_W'(0),
    EV_PILEUP  = EV_STATUS_W'(1),
    EV_STALE   = EV_STATUS_W'(2),
    EV_ENERGY  = EV_STATUS_W'(3)
  } ev_status_e;

  typedef logic [NUM_CHANNELS-1:0][BASELINE_W-1:0] baselines_t;
  typedef logic [NUM_CHANNELS-1:0][LANE_E_W-1:0]   lane_energy_t;

  // trigger record, ingest to trigger queue
  typedef struct packed {
    logic [BLOCK_W-1:0]      block;
    logic [SAMPLE_IDX_W-1:0] index;
    coarse_t                 coarse;
    baselines_t              baseline;
    logic                    tail;
    logic                    close;
  } trig_t;

  // pulse engine result
  typedef struct packed {
    ev_status_e              status;
    logic [BLOCK_W-1:0]      block;
    coarse_t                 coarse;
    lane_energy_t            lane;
    // sum over the four lanes of the LANE_FRAC_W bits below each floor
    logic [FRAC_SUM_W-1:0]   frac_sum;
  } pe_event_t;

  // position result
  typedef struct packed {
    ev_status_e              status;
    logic [BLOCK_W-1:0]      block;
    coarse_t                 coarse;
    logic [ANGER_SUM_W-1:0]  sum;
    logic [FRAC_SUM_W-1:0]   frac_sum;
    logic [MAP_BIN_W-1:0]    ix;
    logic [MAP_BIN_W-1:0]    iy;
    logic [XTAL_W-1:0]       crystal;
    logic                    layer;
    logic                    sum_zero;
  } anger_event_t;

  // calibrated energy
  typedef struct packed {
    ev_status_e              status;
    logic [BLOCK_W-1:0]      block;
    coarse_t                 coarse;
    logic [XTAL_W-1:0]       crystal;
    logic                    layer;
    logic [ENERGY_W-1:0]     energy;
    // scatter recovery: an ok event with ICS_E_LOW <= E < E_LOW
    logic                    partial;
    // walk sum S256 = 256 S + fraction sum + 2, for the time-walk correction
    logic [WALK_S_W-1:0]     walk_sum;
  } energy_event_t;

  // extended TDC hit
  typedef struct packed {
    logic [BLOCK_W-1:0]      block;
    coarse_t                 coarse;
    logic [FINE_W-1:0]       frac;
  } hit_t;

  typedef struct packed {
    time_t                   ts;
    logic [CRYSTAL_W-1:0]    crystal;
    logic                    layer;
    logic [ENERGY_W-1:0]     energy;
  } single_t;

  // single or watermark; a watermark uses ts only
  typedef struct packed {
    logic                    wm;
    single_t                 single;
  } beat_t;

  // merged beat; origin 0 is local, i + 1 is import i
  typedef struct packed {
    logic                    wm;
    single_t                 single;
    logic [ORIGIN_W-1:0]     origin;
    logic                    owned;
  } mbeat_t;

  typedef struct packed {
    logic [CRYSTAL_W-1:0]    crystal_a;
    logic [CRYSTAL_W-1:0]    crystal_b;
    logic signed [TOF_W-1:0] tof;
    logic [ENERGY_W-1:0]     energy_a;
    logic [ENERGY_W-1:0]     energy_b;
    logic                    layer_a;
    logic                    layer_b;
    time_t                   ts;
  } pair_t;

  // ---------------------------------------------------------------------------
  // Units, in clock-gate and idle bit order
  // ---------------------------------------------------------------------------
  localparam int U_INGEST = 0;
  localparam int U_PULSE  = 1;
  localparam int U_ANGER  = 2;
  localparam int U_ENERGY = 3;
  localparam int U_TDC    = 4;
  localparam int U_MATCH  = 5;
  localparam int U_SORT   = 6;
  localparam int U_XCHG   = 7;
  localparam int U_COINC  = 8;
  localparam int U_LM     = 9;
  localparam int U_CSR    = 10;
  localparam int U_LIVE   = 11;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int CNT_W      = 32;
  localparam int CNT_INC_W  = 5;
  localparam int NUM_CNT    = 64;
  localparam int CNT_IDX_W  = 6;

  typedef logic [CNT_INC_W-1:0] cnt_inc_t;

  localparam int CNT_TRIGGERS           = 0;
  localparam int CNT_TAIL_TRIGGERS      = 1;
  localparam int CNT_STROBE_ERR         = 2;
  localparam int CNT_QUEUE_OVF          = 3;
  localparam int CNT_STALE              = 4;
  localparam int CNT_PILEUP             = 5;
  localparam int CNT_PE_EVENTS          = 6;
  localparam int CNT_PE_BUSY            = 7;
  localparam int CNT_SUM_ZERO           = 8;
  localparam int CNT_ENERGY_REJECT      = 9;
  localparam int CNT_HIST_DROP          = 10;
  localparam int CNT_TDC_HITS           = 11;
  localparam int CNT_TDC_DISCARD        = 12;
  localparam int CNT_TDC_ORPHAN         = 13;
  localparam int CNT_ADC_ORPHAN         = 14;
  localparam int CNT_SINGLES            = 15;
  localparam int CNT_SORT_LATE          = 16;
  localparam int CNT_SORT_EARLY         = 17;
  localparam int CNT_EXPORT_SINGLES     = 18;
  localparam int CNT_EXPORT_DROP        = 19;
  localparam int CNT_LOCAL_OVF          = 20;
  localparam int CNT_IMPORT_SINGLES     = 21;
  localparam int CNT_IMPORT_DISCARD     = 22;
  localparam int CNT_IMPORT_ORDER       = 23;
  localparam int CNT_IMPORT_STALE       = 24;
  localparam int CNT_P_PAIRS            = 25;
  localparam int CNT_P_ELSEWHERE        = 26;
  localparam int CNT_P_MULT_LOCAL       = 27;
  localparam int CNT_P_MULT_IMPORT      = 28;
  localparam int CNT_P_UNPAIRED_LOCAL   = 29;
  localparam int CNT_P_UNPAIRED_IMPORT  = 30;
  localparam int CNT_P_OVF_LOCAL        = 31;
  localparam int CNT_P_OVF_IMPORT       = 32;
  localparam int CNT_D_PAIRS            = 33;
  localparam int CNT_D_ELSEWHERE        = 34;
  localparam int CNT_D_MULT_LOCAL       = 35;
  localparam int CNT_D_MULT_IMPORT      = 36;
  localparam int CNT_D_UNPAIRED_LOCAL   = 37;
  localparam int CNT_D_UNPAIRED_IMPORT  = 38;
  localparam int CNT_D_OVF_LOCAL        = 39;
  localparam int CNT_D_OVF_IMPORT       = 40;
  localparam int CNT_DELAY_DROP         = 41;
  localparam int CNT_LM_WORDS           = 42;
  localparam int CNT_LM_DROP_PROMPT     = 43;
  localparam int CNT_LM_DROP_DELAYED    = 44;
  localparam int CNT_LM_DROP_TAG        = 45;
  localparam int CNT_LM_DROP_SNAPSHOT   = 46;
  localparam int CNT_TIME_TAGS          = 47;
  localparam int CNT_GATE_TAGS          = 48;
  localparam int CNT_SNAPSHOTS          = 49;
  localparam int CNT_DELAY_FLUSH        = 50;
  localparam int CNT_ICS_RECOVERED      = 51;
  localparam int CNT_ICS_UNPAIRED       = 52;
  localparam int CNT_LT_FRAMES          = 53;
  localparam int CNT_LT_SATURATED       = 54;
  localparam int CNT_LT_DROP            = 55;
  localparam int CNT_LM_DROP_LIVE       = 56;
  localparam int CNT_LM_COUNT_RECORDS   = 57;
  localparam int CNT_LM_PACKED_WORDS    = 58;
  // counters above the last one used are not built and read zero
  localparam int NUM_CNT_USED           = CNT_LM_PACKED_WORDS + 1;

  // comparator counter block, prompt at CNT_P_PAIRS, delayed at CNT_D_PAIRS
  localparam int COINC_CNT_PAIRS        = 0;
  localparam int COINC_CNT_ELSEWHERE    = 1;
  localparam int COINC_CNT_MULT_LOCAL   = 2;
  localparam int COINC_CNT_MULT_IMPORT  = 3;
  localparam int COINC_CNT_UNP_LOCAL    = 4;
  localparam int COINC_CNT_UNP_IMPORT   = 5;
  localparam int COINC_CNT_OVF_LOCAL    = 6;
  localparam int COINC_CNT_OVF_IMPORT   = 7;
  localparam int COINC_NUM_CNT          = 8;

  // singles held on the delayed path: 32 + 16 queued, 3 in flight, 16 members
  localparam int DELAY_HELD_MAX         = 67;
  localparam int DELAY_HELD_W           = 7;

  // ---------------------------------------------------------------------------
  // Tables behind the indirect window
  // ---------------------------------------------------------------------------
  localparam int TBL_SEL_W  = 4;
  localparam int TBL_ADDR_W = 16;
  localparam int TBL_DATA_W = 32;
  localparam int TBL_MAX_LATENCY = 8;

  localparam logic [TBL_SEL_W-1:0] TBL_COEF     = TBL_SEL_W'(0);
  localparam logic [TBL_SEL_W-1:0] TBL_DESC     = TBL_SEL_W'(1);
  localparam logic [TBL_SEL_W-1:0] TBL_POSMAP   = TBL_SEL_W'(2);
  localparam logic [TBL_SEL_W-1:0] TBL_GAIN     = TBL_SEL_W'(3);
  localparam logic [TBL_SEL_W-1:0] TBL_SKEW     = TBL_SEL_W'(4);
  localparam logic [TBL_SEL_W-1:0] TBL_FINE     = TBL_SEL_W'(5);
  localparam logic [TBL_SEL_W-1:0] TBL_FLOOD    = TBL_SEL_W'(6);
  localparam logic [TBL_SEL_W-1:0] TBL_SPECTRA  = TBL_SEL_W'(7);
  localparam logic [TBL_SEL_W-1:0] TBL_CDHIST   = TBL_SEL_W'(8);
  localparam logic [TBL_SEL_W-1:0] TBL_BASELINE = TBL_SEL_W'(9);
  localparam logic [TBL_SEL_W-1:0] TBL_WALK     = TBL_SEL_W'(10);

  localparam int TBL_COEF_SIZE     = KERNEL_SLOTS * MAX_TAPS;
  localparam int TBL_DESC_SIZE     = KERNEL_SLOTS * 2;
  localparam int TBL_POSMAP_SIZE   = NUM_BLOCKS * MAP_BINS * MAP_BINS;
  localparam int TBL_GAIN_SIZE     = NUM_LAYERS * NUM_BLOCKS * 256;
  localparam int TBL_SKEW_SIZE     = NUM_LAYERS * NUM_BLOCKS * 256;
  localparam int TBL_FINE_SIZE     = NUM_BLOCKS * 128;
  localparam int TBL_FLOOD_SIZE    = MAP_BINS * MAP_BINS;
  localparam int TBL_SPECTRA_SIZE  = SPEC_SELECTS * SPEC_BINS;
  localparam int TBL_CDHIST_SIZE   = CD_BINS;
  localparam int TBL_BASELINE_SIZE = NUM_LANES;
  // segment words at block * 16 + k, descriptors at 128 + block
  localparam int TBL_WALK_DESC_BASE = NUM_BLOCKS * WALK_SEGS;
  localparam int TBL_WALK_SIZE      = TBL_WALK_DESC_BASE + NUM_BLOCKS;

  // ---------------------------------------------------------------------------
  // Configuration, as held by brg_csr
  // ---------------------------------------------------------------------------
  // register fields without a width of their own elsewhere
  localparam int BASELINE_HOLD_W = 8;
  localparam int FREEZE_MAX_W    = 16;
  localparam int SPEC_SHIFT_W    = 4;
  localparam int CD_LOG2_W       = 5;
  localparam int MATCH_OFFSET_W  = 16;
  localparam int MATCH_TOL_W     = 8;
  localparam int HIT_TIMEOUT_W   = 16;
  localparam int SORT_LATENCY_W  = 16;
  localparam int WM_INTERVAL_W   = 16;
  localparam int STALE_LIMIT_W   = 16;
  localparam int LM_ESHIFT_W     = 4;
  localparam int TAG_INTERVAL_W  = 32;
  localparam int SNAP_INTERVAL_W = 32;

  typedef struct packed {
    logic                    enable;
    logic                    owned;
    logic [SECTOR_W-1:0]     sector;
  } import_cfg_t;

  typedef struct packed {
    logic                    enable;
    logic                    layer;
    logic [LOCAL_XTAL_W-1:0] crystal;
  } spec_sel_t;

  typedef struct packed {
    // control
    logic                                 run;
    logic                                 reject_both;
    logic                                 flood_window_only;
    logic                                 cd_mode;
    logic                                 delayed_enable;
    logic                                 tag_enable;
    logic                                 snap_periodic;
    logic                                 gate_rise;
    logic                                 gate_fall;
    logic                                 lm_doi;
    logic                                 ics_enable;
    logic                                 lt_enable;
    logic                                 rs_enable;
    // WALK_CTRL.WALK_EN, written only while STATUS.IDLE is set
    logic                                 walk_enable;
    logic [SECTOR_W-1:0]                  sector_id;
    // ingest
    logic [NUM_BLOCKS-1:0][BLOCK_SUM_W-1:0] trig_thresh;
    logic [NUM_BLOCKS-1:0][BLOCK_SUM_W-1:0] rearm_thresh;
    logic [BASELINE_HOLD_W-1:0]           baseline_hold;
    logic [BLOCK_SUM_W-1:0]               pileup_step;
    logic [FREEZE_MAX_W-1:0]              freeze_max;
    // pulse engine
    logic [PILEUP_LEN_W-1:0]              pileup_len;
    logic [NUM_BLOCKS-1:0][SLOT_W-1:0]    block_kernel;
    // energy
    logic [ENERGY_W-1:0]                  e_low;
    logic [ENERGY_W-1:0]                  e_high;
    logic [ENERGY_W-1:0]                  ics_e_low;
    logic [BLOCK_W-1:0]                   flood_block;
    logic [SPEC_SHIFT_W-1:0]              spec_shift;
    spec_sel_t [SPEC_SELECTS-1:0]         spec_sel;
    // tdc
    logic [BLOCK_W-1:0]                   cd_block;
    logic [CD_LOG2_W-1:0]                 cd_log2;
    // match
    logic signed [MATCH_OFFSET_W-1:0]     match_offset;
    logic [MATCH_TOL_W-1:0]               match_tol;
    logic [HIT_TIMEOUT_W-1:0]             hit_timeout;
    // sort and exchange
    logic [SORT_LATENCY_W-1:0]            sort_latency;
    logic [WM_INTERVAL_W-1:0]             wm_interval;
    logic [STALE_LIMIT_W-1:0]             stale_limit;
    // scatter recovery: window in periods, adjacency row r = blocks adjacent to r
    logic [ICS_WINDOW_W-1:0]              ics_window;
    logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] ics_adj;
    import_cfg_t [NUM_IMPORTS-1:0]        imports;
    // coincidence
    logic [WINDOW_W-1:0]                  window;
    logic [NUM_SECTORS-1:0]               fan;
    logic [DELAY_W-1:0]                   delay_offset;
    // list mode
    logic [LM_ESHIFT_W-1:0]               lm_eshift;
    logic [TAG_INTERVAL_W-1:0]            tag_interval;
    logic [SNAP_INTERVAL_W-1:0]           snap_interval;
    // live time, frame length as written (used clamped)
    logic [LT_LOG2_W-1:0]                 lt_log2;
    // list-mode compression, as written (brg_lm clamps at the RUN rise)
    logic                                 lm_compress;
    logic [PACK_TOF_SHIFT_W-1:0]          lm_tof_shift;
    logic [PACK_TOF_SHORT_W-1:0]          lm_tof_short;
    logic                                 lm_e_drop;
    logic [PACK_E_SHORT_W-1:0]            lm_e_short;
    logic [PACK_E_BASE_W-1:0]             lm_e_base;
    logic [PACK_FLUSH_W-1:0]              lm_flush;
  } cfg_t;

  // packer input: a record of a pair, a tag marker carrying its tag word, or
  // the RUN-rise entry carrying the format word of the new settings
  typedef enum logic [PACK_KIND_W-1:0] {
    PACK_RECORD = PACK_KIND_W'(0),
    PACK_MARKER = PACK_KIND_W'(1),
    PACK_RISE   = PACK_KIND_W'(2)
  } pack_kind_e;

  typedef struct packed {
    pack_kind_e              kind;
    logic                    delayed;
    logic                    layer_a;
    logic                    layer_b;
    logic [LM_W-1:0]         word;
  } pack_in_t;

  // one-clock command pulses from brg_csr
  typedef struct packed {
    logic                    time_load;
    logic                    snapshot;
    logic                    flood_clear;
    logic                    spec_clear;
    logic                    cd_build;
    logic                    cd_clear;
  } cmd_t;

  // ---------------------------------------------------------------------------
  // Modular time comparison
  // ---------------------------------------------------------------------------
  function automatic logic time_lt(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic logic time_le(input time_t a, input time_t b);
    return !time_lt(b, a);
  endfunction

  function automatic logic coarse_lt(input coarse_t a, input coarse_t b);
    coarse_t diff;
    diff = a - b;
    return diff[COARSE_W-1];
  endfunction

  function automatic time_t coarse_to_time(input coarse_t c);
    return {c, {FRAC_W{1'b0}}};
  endfunction

endpackage
