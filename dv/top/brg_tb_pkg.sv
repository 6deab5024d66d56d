// =============================================================================
// brg_tb_pkg.sv : port agents and scanner model of the top testbench
// =============================================================================

package brg_tb_pkg;

  import brg_pkg::*;
  import brg_reg_pkg::*;
  import brg_model_pkg::*;

  typedef virtual brg_tb_if vif_t;

  localparam real TWO_PI = 6.283185307179586;

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    if (u1 < 1.0e-12) u1 = 1.0e-12;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  // exponential gap with a given mean
  function automatic real exp_gap(real mean);
    real u;
    u = uniform();
    if (u < 1.0e-12) u = 1.0e-12;
    return -mean * $ln(u);
  endfunction

  // ---------------------------------------------------------------------------
  // Block geometry of the sector
  // ---------------------------------------------------------------------------
  // BLOCKS_ROW: the eight blocks sit in one row around the ring, block b between
  // b - 1 and b + 1, and blocks 0 and 7 border other sectors.
  // BLOCKS_TWO_RINGS: two axial rings of four, blocks 0 to 3 and 4 to 7, each block
  // next to its neighbours in the ring and to the block beside it in the other ring.
  typedef enum int {
    BLOCKS_ROW,
    BLOCKS_TWO_RINGS
  } block_layout_e;

  // adjacency rows, row r in bits [8r+7:8r]; ICS_ADJ[0] takes bits [31:0], ICS_ADJ[1] [63:32]
  function automatic bit [63:0] adjacency_rows(block_layout_e layout);
    bit [63:0] rows;
    rows = '0;
    for (int r = 0; r < NUM_BLOCKS; r++) begin
      for (int c = 0; c < NUM_BLOCKS; c++) begin
        case (layout)
          BLOCKS_ROW: rows[8*r+c] = (c == r - 1) || (c == r + 1);
          BLOCKS_TWO_RINGS: begin
            rows[8*r+c] = (r / 4 == c / 4 && (c == r - 1 || c == r + 1)) || (c == (r + 4) % 8);
          end
          default: ;
        endcase
      end
    end
    return rows;
  endfunction

  function automatic bit [31:0] adjacency_word(bit [63:0] rows, int k);
    return rows[32*k+:32];
  endfunction

  // adjacency as the sorter reads it: symmetric, diagonal ignored
  function automatic bit blocks_adjacent(bit [63:0] rows, int a, int b);
    return a != b && (rows[8*a+b] || rows[8*b+a]);
  endfunction

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  class brg_knobs;
    rand int unsigned local_rate_khz;
    rand int unsigned true_percent;
    rand int unsigned pileup_percent;
    rand int unsigned import_rate_khz;
    rand int unsigned link_delay;
    rand int unsigned wm_cadence;
    rand int unsigned lm_ready_percent;
    rand int unsigned exp_ready_percent;
    rand int unsigned tdc_latency_max;
    rand bit          reject_both;

    // live time and its randoms estimate, off unless a test sets them
    bit               lt_enable;
    int unsigned      lt_log2;
    bit               rs_enable;

    // Block rates that change at every 2^rate_frame_log2 periods (0 keeps one rate),
    // each block's factor drawn from 1 - rate_spread to 1 + rate_spread
    int unsigned      rate_frame_log2;
    real              rate_spread;

    int               num_imports;
    bit [7:0]         import_enable;
    bit [7:0]         import_owned;
    int               sector_id;
    int               window;
    bit               delayed_enable;
    real              noise_sigma;
    real              drift_codes;
    bit               random_init;
    bit               two_layer;
    bit               lm_doi;
    bit               lm_compress;

    // Remote sectors that export only singles inside their own energy window, on the
    // local energy scale. Off by default, which keeps the stimulus of other tests.
    bit               remote_windowed;
    real              remote_kev_low;
    real              remote_kev_high;

    // Energy window, inter-block scatter and its recovery. None of these is rand,
    // so that the solver gives every existing test the knob values it had.
    int               e_low;
    int               e_high;
    int               scatter_percent;
    bit               ics_enable;
    int               ics_e_low;
    int               ics_window;
    block_layout_e    block_layout;
    bit [63:0]        ics_adjacency;

    // Time walk: walk_render adds each block's walk to its TDC hit times, walk_en loads
    // the fitted WALK table and sets WALK_EN at bring-up. The jitter is drawn only with
    // walk_render set, so other runs keep their stimulus.
    bit               walk_render;
    bit               walk_en;
    real              walk_jitter_ps;

    constraint c_rates {
      local_rate_khz inside {[200 : 1200]};
      true_percent inside {[30 : 70]};
      pileup_percent inside {[0 : 3]};
      import_rate_khz inside {[100 : 600]};
      link_delay inside {[1200 : 1500]};
      wm_cadence inside {[64 : 300]};
      lm_ready_percent == 100;
      exp_ready_percent == 100;
      tdc_latency_max inside {[2 : 12]};
    }

    function new();
      num_imports    = 1;
      import_enable  = 8'h01;
      import_owned   = 8'h01;
      sector_id      = 2;
      window         = 4;
      delayed_enable = 1;
      noise_sigma    = 1.5;
      drift_codes    = 3.0;
      random_init    = 0;
      two_layer      = 0;
      lm_doi         = 0;
      lm_compress    = 0;
      remote_windowed = 0;
      remote_kev_low  = 0.0;
      remote_kev_high = 0.0;
      e_low           = 1000;
      e_high          = 40000;
      scatter_percent = 0;
      ics_enable      = 0;
      ics_e_low       = 0;
      ics_window      = int'(RST_ICS_WINDOW);
      block_layout    = BLOCKS_ROW;
      ics_adjacency   = '0;
      lt_enable       = 0;
      lt_log2         = RST_LT_LOG2;
      rs_enable       = 0;
      rate_frame_log2 = 0;
      rate_spread     = 0.8;
      walk_render     = 0;
      walk_en         = 0;
      walk_jitter_ps  = 20.0;
      // +LT_LOG2=n runs any test with live time on, +RS_EN adds the randoms estimate,
      // +RATE_FRAME_LOG2=n runs it with changing rates
      if ($value$plusargs("LT_LOG2=%d", lt_log2)) lt_enable = 1;
      rs_enable = $test$plusargs("RS_EN");
      void'($value$plusargs("RATE_FRAME_LOG2=%d", rate_frame_log2));
    endfunction

    // recovery on, with the adjacency of the chosen layout
    function void recovery(int ics_e_low, int ics_window = 1);
      this.ics_enable    = 1;
      this.ics_e_low     = ics_e_low;
      this.ics_window    = ics_window;
      this.ics_adjacency = adjacency_rows(block_layout);
    endfunction

    // ICS registers away from their reset values
    function bit recovery_configured();
      return ics_e_low != 0 || ics_window != int'(RST_ICS_WINDOW) || ics_adjacency != '0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB4 master
  // ---------------------------------------------------------------------------
  class brg_apb_agent;
    vif_t            vif;
    int              errors_seen;
    longint unsigned last_now;
    int              table_refusals;

    function new(vif_t vif);
      this.vif = vif;
    endfunction

    task idle_bus();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    task transfer(bit write, reg_addr_t addr, bit [31:0] wdata, bit [3:0] strb,
                  output bit [31:0] rdata, output bit err);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : '0;
      vif.pstrb   <= write ? strb : '0;
      vif.pprot   <= '0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do @(posedge vif.clk); while (vif.pready !== 1'b1);
      rdata    = vif.prdata;
      err      = vif.pslverr;
      last_now = vif.now;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(reg_addr_t addr, bit [31:0] data, bit expect_err = 0);
      bit [31:0] rdata;
      bit err;
      transfer(1, addr, data, 4'hf, rdata, err);
      if (err !== expect_err) begin
        $error("APB write 0x%04h: PSLVERR %0b, expected %0b", addr, err, expect_err);
        errors_seen++;
      end
    endtask

    task read(reg_addr_t addr, output bit [31:0] data, input bit expect_err = 0);
      bit err;
      transfer(0, addr, '0, 4'h0, data, err);
      if (err !== expect_err) begin
        $error("APB read 0x%04h: PSLVERR %0b, expected %0b", addr, err, expect_err);
        errors_seen++;
      end
    endtask

    task table_write(bit [3:0] sel, int addr, int data[$]);
      bit [31:0] rdata;
      bit err;
      write(REG_TBL_SEL, 32'(sel));
      write(REG_TBL_ADDR, 32'(addr));
      foreach (data[i]) begin
        // an access refused while a unit is busy leaves TBL_ADDR alone, so it is repeated
        for (int attempt = 0; attempt < 16; attempt++) begin
          transfer(1, REG_TBL_DATA, 32'(data[i]), 4'hf, rdata, err);
          if (err === 1'b0) break;
          table_refusals++;
        end
        if (err !== 1'b0) begin
          $error("table %0d entry %0d: write refused 16 times", sel, addr + i);
          errors_seen++;
        end
      end
    endtask

    task table_read(bit [3:0] sel, int addr, int count, output int data[$]);
      bit [31:0] value;
      data.delete();
      write(REG_TBL_SEL, 32'(sel));
      write(REG_TBL_ADDR, 32'(addr));
      repeat (count) begin
        bit err;
        for (int attempt = 0; attempt < 16; attempt++) begin
          transfer(0, REG_TBL_DATA, '0, 4'h0, value, err);
          if (err === 1'b0) break;
          table_refusals++;
        end
        data.push_back(int'(value));
      end
    endtask

    task read_counter(int index, output bit [31:0] value);
      read(reg_addr_t'(REG_COUNTER + 4 * index), value);
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Scanner: photons, light sharing, pulse waveforms and TDC words
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned t_fx;
    real             amp[NUM_CHANNELS];
  } pulse_t;

  typedef struct {
    longint unsigned due;
    bit [31:0]       word;
  } tdc_word_t;

  typedef struct {
    longint unsigned ts;
    int              crystal;
    int              energy;
    int              layer;
  } remote_t;

  // one local deposit as the scanner made it; scatter is the photon's number for
  // the two deposits of an inter-block scatter and -1 otherwise
  typedef struct {
    longint unsigned t_fx;
    int              block;
    int              crystal;
    int              layer;
    real             kev;
    int              scatter;
  } deposit_t;

  // scatter photons against the recovery settings, from the deposited energies
  typedef struct {
    int  photons;
    int  both_partial;
    int  recoverable;
    int  first_full;
    int  second_full;
    int  below_floor;
    int  expected_joins;
    real fraction;
    int  surviving_pairs;
    int  surviving_joins;
  } scatter_expect_t;

  // one strobe of a block set by the test, in codes above the pedestal
  typedef struct {
    int excess[NUM_CHANNELS];
    int pedestal_step;
    bit hit;
    bit partner;
  } forced_t;

  // Two-layer block: LYSO layers of 7 mm each, linear attenuation 0.87 / cm at
  // 511 keV. Depth of absorption within the 14 mm stack follows the truncated
  // exponential, so the front layer takes 1 - exp(-0.609), divided by
  // 1 - exp(-1.218), of the photons (64.8 %).
  localparam real LYSO_MU_PER_MM  = 0.087;
  localparam real LAYER_DEPTH_MM  = 7.0;
  localparam real CRYSTAL_PITCH   = 0.85 / 8.0;

  // Energy E per keV of a deposit with the tables that the environment loads, measured
  // on pulses of 60 to 600 keV (18.9 to 20.8 by photon phase and energy). Deposits
  // below about 50 keV do not reach the trigger threshold.
  localparam real ENERGY_PER_KEV  = 19.5;
  localparam real TRIGGER_KEV     = 50.0;

  typedef real block_rates_t[NUM_BLOCKS];

  // Time walk. One clock period is 2,777.78 ps and 4,096 fraction units.
  localparam real PERIOD_PS       = 1.0e6 / 360.0;
  localparam real PS_PER_FRACTION = PERIOD_PS / 4096.0;

  // residual sixteenths of a fine entry about its rounded fraction
  localparam int  FINE_RESIDUAL_MIN = -8;
  localparam int  FINE_RESIDUAL_MAX = 7;

  // Walk curves a / sqrt(S) + c on the reference kernel (output shift 8) pass through
  // about 1 ns at S = 870 (50 keV) and 100 ps at S = 8,600 (511 keV), each block
  // a few percent apart from the next.
  localparam real WALK_LOW_SUM    = 870.0;
  localparam real WALK_PEAK_SUM   = 8600.0;
  localparam real WALK_LOW_PS     = 1000.0;
  localparam real WALK_PEAK_PS    = 100.0;
  localparam int  WALK_REF_SHIFT  = 8;

  // one rendered hit: true and hit times, the predicted sum and the walk added
  typedef struct {
    longint unsigned t_fx;
    longint unsigned hit_fx;
    int              block;
    int              crystal;
    real             kev;
    real             sum;
    real             walk_fx;
  } walk_hit_t;

  class brg_scanner;
    brg_knobs    knobs;
    real         pedestal[NUM_LANES];
    real         phase[NUM_LANES];
    real         light_yield[NUM_BLOCKS][256];
    real         back_yield[NUM_BLOCKS][256];
    int          layer_photons[2];
    real         fine_real[NUM_BLOCKS][128];
    real         drift_period;
    real         tau_rise;
    real         tau_decay;
    real         shape_norm;
    real         amp_511;
    pulse_t      pulses[NUM_BLOCKS][$];
    forced_t     forced[NUM_BLOCKS][$];
    tdc_word_t   tdc_q[$];
    remote_t     remote_q[NUM_IMPORTS][$];
    real         next_local;
    real         next_import[NUM_IMPORTS];
    int          photons;
    int          pairs_made;
    int          pileups_made;
    bit          noise_on;
    deposit_t    deposits[$];
    int          scatters_made;

    // block rate factors of the current rate frame, and an optional schedule of them
    // that replaces the random draw, entry j mod size in frame j
    block_rates_t rate_schedule[$];
    real          rate_factor[NUM_BLOCKS];
    longint       rate_frame;
    block_rates_t rate_history[longint];
    longint       block_photons[NUM_BLOCKS];

    // walk per block, the kernel settings it is derived from and the hits rendered
    brg_model_cfg cfg;
    real          walk_a[NUM_BLOCKS];
    real          walk_c[NUM_BLOCKS];
    longint       strobe_phase;
    walk_hit_t    walk_hits[$];

    function new(brg_knobs knobs);
      real peak;
      this.knobs   = knobs;
      drift_period = 36000.0;
      tau_rise     = 0.7;
      tau_decay    = 3.6;
      amp_511      = 1600.0;
      noise_on     = 1;
      foreach (pedestal[l]) begin
        pedestal[l] = 380.0 + 9.0 * l + 20.0 * uniform();
        phase[l]    = TWO_PI * uniform();
      end
      foreach (light_yield[b, c]) light_yield[b][c] = 0.88 + 0.24 * uniform();

      // The back layer is drawn from no random stream, so that single-layer runs keep
      // their stimulus. Its light reaches the sensors through the front layer and is
      // about 15 % lower.
      foreach (back_yield[b, c]) begin
        real spread;
        spread = (b * 256 + c) * 0.6180339887;
        back_yield[b][c] = 0.72 + 0.2 * (spread - $floor(spread));
      end
      foreach (fine_real[b, c]) begin
        fine_real[b][c] = 4096.0 * (c + 0.5) / 128.0 + 9.0 * $sin(TWO_PI * c / 128.0 + b);
      end
      foreach (rate_factor[b]) begin
        rate_factor[b]   = 1.0;
        block_photons[b] = 0;
      end
      rate_frame = -1;
      strobe_phase = -1;
      foreach (walk_a[b]) begin
        real low_ps;
        real peak_ps;
        low_ps    = WALK_LOW_PS * (0.9 + 0.03 * b);
        peak_ps   = WALK_PEAK_PS * (0.8 + 0.06 * b);
        walk_a[b] = (low_ps - peak_ps) / (1.0 / $sqrt(WALK_LOW_SUM) - 1.0 / $sqrt(WALK_PEAK_SUM));
        walk_c[b] = peak_ps - walk_a[b] / $sqrt(WALK_PEAK_SUM);
      end
      peak = 0.0;
      for (int i = 0; i < 400; i++) begin
        if (shape(i * 0.02) > peak) peak = shape(i * 0.02);
      end
      shape_norm = peak;
    endfunction

    // unnormalised pulse at t samples after the photon
    function real shape(real t);
      if (t <= 0.0) return 0.0;
      return $exp(-t / tau_decay) - $exp(-t / tau_rise);
    endfunction

    // ---- tables the testbench loads -----------------------------------------
    // The entry is 16 round(x) plus the rounded sixteenths of x - round(x), limited to
    // -8 .. 7, so that a timestamp with WALK_EN clear rounds to round(x) exactly.
    function int fine_entry(int b, int c);
      int whole;
      int residual;
      whole    = int'($floor(fine_real[b][c] + 0.5));
      residual = int'($floor(16.0 * (fine_real[b][c] - real'(whole)) + 0.5));
      if (residual > FINE_RESIDUAL_MAX) residual = FINE_RESIDUAL_MAX;
      if (residual < FINE_RESIDUAL_MIN) residual = FINE_RESIDUAL_MIN;
      return 16 * whole + residual;
    endfunction

    function real yield_of(int b, int c, int layer);
      return (layer == 0) ? light_yield[b][c] : back_yield[b][c];
    endfunction

    function int gain_entry(int b, int c, int layer = 0);
      return int'($floor(16384.0 * 1.15 / yield_of(b, c, layer) + 0.5));
    endfunction

    // skews differ between layers, so a mixed-up layer moves the timestamp
    function int skew_entry(int b, int c, int layer = 0);
      return ((b * 37 + c * 11 + layer * 333) % 401) - 200;
    endfunction

    static function real crystal_position(int index);
      return 0.85 * ((index + 0.5) / 8.0 - 1.0);
    endfunction

    // the back layer sits half a pitch further in x and in y
    static function real layer_position(int index, int layer);
      return crystal_position(index) + 0.5 * CRYSTAL_PITCH * layer;
    endfunction

    static function int clamp_index(int index);
      if (index < 0) return 0;
      if (index > 15) return 15;
      return index;
    endfunction

    // nearest crystal centre to a map bin, [8] layer and [7:0] crystal
    function int posmap_entry(int ix, int iy);
      real u;
      real v;
      int col[2];
      int row[2];
      real distance[2];
      u = (ix + 0.5) / 32.0 - 1.0;
      v = (iy + 0.5) / 32.0 - 1.0;
      col[0] = clamp_index(int'($floor((u / 0.85 + 1.0) * 8.0)));
      row[0] = clamp_index(int'($floor((v / 0.85 + 1.0) * 8.0)));
      if (!knobs.two_layer) return row[0] * 16 + col[0];
      col[1] = clamp_index(int'($floor((u / 0.85 + 1.0) * 8.0 - 0.5)));
      row[1] = clamp_index(int'($floor((v / 0.85 + 1.0) * 8.0 - 0.5)));
      for (int layer = 0; layer < 2; layer++) begin
        distance[layer] = (u - layer_position(col[layer], layer)) ** 2 +
                          (v - layer_position(row[layer], layer)) ** 2;
      end
      if (distance[1] < distance[0]) return 256 + row[1] * 16 + col[1];
      return row[0] * 16 + col[0];
    endfunction

    // layer of a photon from its depth of absorption in the stack
    function int draw_layer();
      real total;
      real depth;
      total = 1.0 - $exp(-LYSO_MU_PER_MM * 2.0 * LAYER_DEPTH_MM);
      depth = -$ln(1.0 - uniform() * total) / LYSO_MU_PER_MM;
      return (depth >= LAYER_DEPTH_MM) ? 1 : 0;
    endfunction

    // ---- photons ------------------------------------------------------------
    function real draw_energy_kev();
      if (uniform() < 0.6) return 511.0 * (1.0 + 0.05 * gaussian());
      return 150.0 + 190.0 * uniform();
    endfunction

    function void add_local(int b, int crystal, real kev, longint unsigned t_fx,
                            int tdc_latency, int layer = 0);
      add_deposit(b, crystal, kev, t_fx, tdc_latency, layer, -1);
      photons++;
      layer_photons[layer]++;
    endfunction

    // lane amplitudes of a deposit, by light sharing over the four channels
    function void pulse_amp(int b, int crystal, int layer, real kev, output real amp[NUM_CHANNELS]);
      real x;
      real y;
      real total;
      x = layer_position(crystal % 16, layer);
      y = layer_position(crystal / 16, layer);
      total = amp_511 * kev / 511.0 * yield_of(b, crystal, layer) / shape_norm;
      amp[0] = total * (1.0 - x) * (1.0 + y) / 4.0;
      amp[1] = total * (1.0 + x) * (1.0 + y) / 4.0;
      amp[2] = total * (1.0 - x) * (1.0 - y) / 4.0;
      amp[3] = total * (1.0 + x) * (1.0 - y) / 4.0;
    endfunction

    // energy whose noise-free S at block b, crystal and time t_fx is the given sum
    function real kev_for_sum(int b, int crystal, real sum, longint unsigned t_fx, int layer = 0);
      real amp[NUM_CHANNELS];
      real kev;
      real got;
      kev = 511.0;
      for (int pass = 0; pass < 3; pass++) begin
        pulse_amp(b, crystal, layer, kev, amp);
        got = expected_sum(b, amp, t_fx);
        if (got <= 0.0) return kev;
        kev = kev * sum / got;
      end
      return kev;
    endfunction

    // a pulse in one block with its own TDC hit
    function void add_deposit(int b, int crystal, real kev, longint unsigned t_fx,
                              int tdc_latency, int layer, int scatter);
      pulse_t p;
      tdc_word_t w;
      int code;
      longint unsigned hit_fx;
      p.t_fx = t_fx;
      pulse_amp(b, crystal, layer, kev, p.amp);
      pulses[b].push_back(p);
      hit_fx = knobs.walk_render ? walked_hit(b, crystal, kev, p, t_fx) : t_fx;
      code = int'((hit_fx & 4095) >> 5);
      w.word = {3'(b), 7'(code), 22'(hit_fx >> FRAC_W)};
      w.due  = (hit_fx >> FRAC_W) + longint'(tdc_latency);
      tdc_q.push_back(w);
      deposits.push_back('{t_fx, b, crystal, layer, kev, scatter});
    endfunction

    // ---- time walk ---------------------------------------------------------------
    // The walk follows the pulse amplitude, so a kernel with a larger output shift sees
    // the same walk at a smaller S.
    function real walk_real_ps(int block, real sum);
      real scaled;
      scaled = sum;
      if (cfg != null) begin
        scaled = sum * real'(longint'(1) << cfg.kernel_shift(cfg.block_kernel[block])) /
                 real'(1 << WALK_REF_SHIFT);
      end
      if (scaled < 1.0) scaled = 1.0;
      return walk_a[block] / $sqrt(scaled) + walk_c[block];
    endfunction

    function int walk_ps(int block, real sum);
      return int'($floor(walk_real_ps(block, sum) + 0.5));
    endfunction

    function real walk_fraction(int block, real sum);
      return walk_real_ps(block, sum) / PS_PER_FRACTION;
    endfunction

    // Noise-free sum S that block b computes for a pulse: the trigger on the first
    // strobe whose block sum reaches TRIG_THRESH, the slot's kernel over its window,
    // the peak over its outputs and the output shift. Strobes sit every 4 periods at
    // the phase seen by render(); before the first strobe the phase is taken as 0.
    function real expected_sum(int b, real amp[NUM_CHANNELS], longint unsigned t_fx);
      int     slot;
      int     m;
      int     nout;
      int     offset;
      int     shift;
      longint first;
      longint trig;
      real    excess[NUM_CHANNELS][$];
      real    total;
      real    best;
      real    lane;
      real    sum;
      longint n0;
      if (cfg == null) return 0.0;
      slot   = cfg.block_kernel[b];
      m      = cfg.kernel_len(slot);
      nout   = cfg.kernel_nout(slot);
      offset = cfg.kernel_offset(slot);
      shift  = cfg.kernel_shift(slot);

      // strobe n at coarse time first + 4 n, from m strobes ahead of the pulse
      first = longint'(t_fx >> FRAC_W);
      first = first - ((first - (strobe_phase < 0 ? 0 : strobe_phase)) & 3) - 4 * longint'(m);
      n0    = 0;
      for (int n = 0; n < 2 * m + 128; n++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          excess[c].push_back(amp[c] * shape(real'((first + 4 * n) * 4096 - longint'(t_fx)) /
                                             16384.0));
        end
      end

      trig = -1;
      for (int n = 0; n < excess[0].size(); n++) begin
        total = 0.0;
        for (int c = 0; c < NUM_CHANNELS; c++) total += excess[c][n];
        if (total >= real'(cfg.trig_thresh[b])) begin
          trig = n;
          break;
        end
      end
      if (trig < 0) return 0.0;

      best = 0.0;
      sum  = 0.0;
      for (int j = 0; j < nout; j++) begin
        real acc[NUM_CHANNELS];
        total = 0.0;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          acc[c] = 0.0;
          for (int k = 0; k < m; k++) begin
            if (trig + offset + j - k >= 0 && trig + offset + j - k < excess[c].size()) begin
              acc[c] += real'(cfg.tap(slot, k)) * excess[c][trig + offset + j - k];
            end
          end
          total += acc[c];
        end
        if (j == 0 || total > best) begin
          best = total;
          sum  = 0.0;
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            lane = acc[c] / real'(longint'(1) << shift);
            if (lane > 0.0) sum += lane;
          end
        end
      end
      return sum;
    endfunction

    // hit time of a deposit with its walk and the timing jitter
    function longint unsigned walked_hit(int b, int crystal, real kev, pulse_t p,
                                         longint unsigned t_fx);
      walk_hit_t h;
      real       shift_fx;
      h.t_fx    = t_fx;
      h.block   = b;
      h.crystal = crystal;
      h.kev     = kev;
      h.sum     = expected_sum(b, p.amp, t_fx);
      h.walk_fx = walk_fraction(b, h.sum);
      shift_fx  = h.walk_fx + knobs.walk_jitter_ps / PS_PER_FRACTION * gaussian();
      h.hit_fx  = longint'(t_fx) + longint'($floor(shift_fx + 0.5));
      walk_hits.push_back(h);
      return h.hit_fx;
    endfunction

    // ---- inter-block scatter ---------------------------------------------------
    // Scattering angle from the Klein-Nishina cross-section by rejection, returned as
    // the energy that the scattered photon carries on.
    function real scattered_kev(real kev);
      real ratio;
      real cosine;
      real p;
      real weight;
      ratio = kev / 511.0;
      forever begin
        cosine = 2.0 * uniform() - 1.0;
        p      = 1.0 / (1.0 + ratio * (1.0 - cosine));
        weight = p * p * (p + 1.0 / p - (1.0 - cosine * cosine));
        if (2.0 * uniform() <= weight) return kev * p;
      end
    endfunction

    function int neighbour_of(int b);
      int others[$];
      for (int c = 0; c < NUM_BLOCKS; c++) begin
        if (blocks_adjacent(adjacency_rows(knobs.block_layout), b, c)) begin
          others.push_back(c);
        end
      end
      return others[$urandom_range(0, others.size() - 1)];
    endfunction

    // The second deposit lies near the edge that the two blocks share: a side edge
    // within a row or ring, the axial edge between the two rings.
    function int edge_crystal(int b, int crystal, int other);
      int near;
      near = (other > b) ? $urandom_range(0, 2) : $urandom_range(13, 15);
      if (knobs.block_layout == BLOCKS_TWO_RINGS && other % 4 == b % 4) begin
        return near * 16 + crystal % 16;
      end
      return (crystal / 16) * 16 + near;
    endfunction

    // A photon of energy kev leaves a Compton deposit in block b and the rest in an
    // adjacent block, both at the same time and each with its own TDC hit.
    function void add_scatter(int b, int crystal, real kev, longint unsigned t_fx, int layer = 0);
      real rest;
      int  other;
      int  other_crystal;
      rest          = scattered_kev(kev);
      other         = neighbour_of(b);
      other_crystal = edge_crystal(b, crystal, other);
      add_scatter_pair(b, crystal, kev - rest, other, other_crystal, rest, t_fx, t_fx,
                       $urandom_range(2, knobs.tdc_latency_max),
                       $urandom_range(2, knobs.tdc_latency_max), layer, local_layer());
    endfunction

    // two deposits of one photon, placed as the test chooses
    function void add_scatter_pair(int b, int crystal, real kev, int other, int other_crystal,
                                   real other_kev, longint unsigned t_fx,
                                   longint unsigned other_t_fx, int tdc_latency = 4,
                                   int other_latency = 4, int layer = 0, int other_layer = 0);
      add_deposit(b, crystal, kev, t_fx, tdc_latency, layer, scatters_made);
      add_deposit(other, other_crystal, other_kev, other_t_fx, other_latency, other_layer,
                  scatters_made);
      scatters_made++;
      photons++;
      layer_photons[layer]++;
    endfunction

    // a deposit of a chosen energy E, at the scale the loaded tables give
    function void add_partial(int b, int crystal, int energy, longint unsigned t_fx,
                              int tdc_latency = 4, int layer = 0);
      add_local(b, crystal, real'(energy) / ENERGY_PER_KEV, t_fx, tdc_latency, layer);
    endfunction

    // ---- expected recovery ---------------------------------------------------------
    function int energy_of(real kev);
      return int'($floor(kev * ENERGY_PER_KEV + 0.5));
    endfunction

    function bit in_partial_band(real kev, int e_low, int ics_e_low);
      return kev >= TRIGGER_KEV && energy_of(kev) >= ics_e_low && energy_of(kev) < e_low;
    endfunction

    // The fraction counts scatter photons whose deposits both fall in the partial band
    // and sum into the energy window. The join count applies the sorter's rule to every
    // deposit made, in time order, so it includes chance joins of unrelated partials.
    // Both use the nominal energy scale and ignore noise and trigger losses. Given the
    // pile-up span in clocks, the surviving counts also leave out every deposit that
    // follows another of its block within the span, and under reject-both the one
    // before it as well.
    function scatter_expect_t scatter_expectation(int e_low, int e_high, int ics_e_low,
                                                  int ics_window, bit [63:0] adjacency,
                                                  int pileup_clocks = 0, bit reject_both = 0);
      scatter_expect_t x;
      deposit_t        first[int];
      int              first_index[int];
      deposit_t        order[$];
      bit              lost[$];
      bit              survives[$];
      int              sum;
      x = '{default: 0};
      x.photons = scatters_made;
      pileup_losses(pileup_clocks, reject_both, lost);
      foreach (deposits[k]) begin
        if (deposits[k].scatter < 0) continue;
        if (!first.exists(deposits[k].scatter)) begin
          first[deposits[k].scatter]       = deposits[k];
          first_index[deposits[k].scatter] = k;
          continue;
        end
        sum = energy_of(first[deposits[k].scatter].kev) + energy_of(deposits[k].kev);
        if (energy_of(first[deposits[k].scatter].kev) >= e_low) x.first_full++;
        else if (energy_of(deposits[k].kev) >= e_low) x.second_full++;
        else if (!in_partial_band(first[deposits[k].scatter].kev, e_low, ics_e_low) ||
                 !in_partial_band(deposits[k].kev, e_low, ics_e_low)) x.below_floor++;
        else begin
          x.both_partial++;
          if (sum >= e_low && sum <= e_high &&
              blocks_adjacent(adjacency, first[deposits[k].scatter].block, deposits[k].block)) begin
            x.recoverable++;
            if (!lost[k] && !lost[first_index[deposits[k].scatter]]) x.surviving_pairs++;
          end
        end
      end
      if (x.photons > 0) x.fraction = real'(x.recoverable) / real'(x.photons);

      // energy rejects never reach the sorter
      foreach (deposits[k]) begin
        if (in_partial_band(deposits[k].kev, e_low, ics_e_low) ||
            (energy_of(deposits[k].kev) >= e_low && energy_of(deposits[k].kev) <= e_high)) begin
          order.push_back(deposits[k]);
          survives.push_back(!lost[k]);
        end
      end
      x.expected_joins = joins_in(order, e_low, e_high, ics_e_low, ics_window, adjacency);
      for (int k = order.size() - 1; k >= 0; k--) if (!survives[k]) order.delete(k);
      x.surviving_joins = joins_in(order, e_low, e_high, ics_e_low, ics_window, adjacency);
      return x;
    endfunction

    // the sorter's pairwise rule over deposits, oldest first
    function int joins_in(deposit_t order[$], int e_low, int e_high, int ics_e_low,
                          int ics_window, bit [63:0] adjacency);
      int i;
      int sum;
      int joins;
      order.sort(d) with (d.t_fx);
      joins = 0;
      i = 0;
      while (i < order.size()) begin
        if (in_partial_band(order[i].kev, e_low, ics_e_low) && i + 1 < order.size() &&
            in_partial_band(order[i+1].kev, e_low, ics_e_low) &&
            blocks_adjacent(adjacency, order[i].block, order[i+1].block) &&
            order[i+1].t_fx - order[i].t_fx <= longint'(ics_window) * 4096) begin
          sum = energy_of(order[i].kev) + energy_of(order[i+1].kev);
          if (sum >= e_low && sum <= e_high) begin
            joins++;
            i += 2;
            continue;
          end
        end
        i++;
      end
      return joins;
    endfunction

    // deposits that a pile-up decision removes, by index into deposits
    function void pileup_losses(int pileup_clocks, bit reject_both, output bit lost[$]);
      longint unsigned last_t[NUM_BLOCKS];
      int              last_k[NUM_BLOCKS];
      int              order[$];
      int              b;
      lost.delete();
      foreach (deposits[k]) lost.push_back(0);
      if (pileup_clocks <= 0) return;
      foreach (deposits[k]) if (deposits[k].kev >= TRIGGER_KEV) order.push_back(k);
      order.sort(k) with (deposits[k].t_fx);
      foreach (last_k[n]) last_k[n] = -1;
      foreach (order[n]) begin
        b = deposits[order[n]].block;
        if (last_k[b] >= 0 &&
            deposits[order[n]].t_fx - last_t[b] < longint'(pileup_clocks) << FRAC_W) begin
          lost[order[n]] = 1;
          if (reject_both) lost[last_k[b]] = 1;
        end
        last_k[b] = order[n];
        last_t[b] = deposits[order[n]].t_fx;
      end
    endfunction

    function void add_remote(int i, int sector, longint unsigned t_fx, real kev);
      remote_t r;
      if (knobs.remote_windowed && (kev < knobs.remote_kev_low || kev > knobs.remote_kev_high)) begin
        return;
      end
      r.ts      = t_fx & TIME_MASK;
      r.crystal = (sector << 11) | int'($urandom_range(0, 2047));
      r.energy  = knobs.remote_windowed ? energy_of(kev) : int'(kev * 32.0);
      r.layer   = knobs.two_layer ? draw_layer() : 0;
      remote_q[i].push_back(r);
    endfunction

    // a photon's layer, drawn only for two-layer blocks to keep other runs' stimulus
    function int local_layer();
      return knobs.two_layer ? draw_layer() : 0;
    endfunction

    // events from the last call up to coarse time now + lead, in fraction units
    function void generate_until(longint unsigned now, int lead);
      real mean_local;
      real t;
      longint unsigned t_fx;
      int b;
      int crystal;
      int imp;
      int enabled[$];
      foreach (knobs.import_enable[i]) if (knobs.import_enable[i]) enabled.push_back(i);
      if (knobs.local_rate_khz > 0) begin
        mean_local = 360000.0 / real'(knobs.local_rate_khz);
        // Changing block rates thin a process at the highest factor, so each block keeps
        // its own Poisson rate within a rate frame.
        if (knobs.rate_frame_log2 > 0) mean_local = mean_local / rate_peak();
        while (next_local < real'(now + lead)) begin
          t     = next_local;
          t_fx  = longint'(t * 4096.0);
          b     = $urandom_range(0, NUM_BLOCKS - 1);
          if (knobs.rate_frame_log2 > 0) begin
            take_rate_frame(t);
            if (uniform() * rate_peak() >= rate_factor[b]) begin
              next_local += exp_gap(mean_local);
              continue;
            end
          end
          block_photons[b]++;
          crystal = $urandom_range(0, 255);
          // the draw for a scatter is made only with scatter on, to keep other runs' stimulus
          if (knobs.scatter_percent > 0 && $urandom_range(0, 99) < knobs.scatter_percent) begin
            add_scatter(b, crystal, draw_energy_kev(), t_fx, local_layer());
          end else begin
            add_local(b, crystal, draw_energy_kev(), t_fx,
                      $urandom_range(2, knobs.tdc_latency_max), local_layer());
          end
          if ($urandom_range(0, 99) < knobs.pileup_percent) begin
            add_local(b, $urandom_range(0, 255), draw_energy_kev(),
                      t_fx + longint'(4.0 * 4096.0 * (2.0 + 30.0 * uniform())),
                      $urandom_range(2, knobs.tdc_latency_max), local_layer());
            pileups_made++;
          end
          if (enabled.size() > 0 && $urandom_range(0, 99) < knobs.true_percent) begin
            imp = enabled[$urandom_range(0, enabled.size() - 1)];
            add_remote(imp, sector_of(imp),
                       t_fx + longint'(4096.0 * 3.0 * (uniform() - 0.5)),
                       draw_energy_kev());
            pairs_made++;
          end
          next_local += exp_gap(mean_local);
        end
      end
      if (knobs.import_rate_khz > 0) begin
        foreach (enabled[k]) begin
          imp = enabled[k];
          while (next_import[imp] < real'(now + lead)) begin
            add_remote(imp, sector_of(imp), longint'(next_import[imp] * 4096.0),
                       draw_energy_kev());
            next_import[imp] += exp_gap(360000.0 / real'(knobs.import_rate_khz));
          end
        end
      end
    endfunction

    // highest block rate factor that the frames can take
    function real rate_peak();
      real peak;
      peak = 1.0 + knobs.rate_spread;
      foreach (rate_schedule[j]) foreach (rate_schedule[j][b]) begin
        if (rate_schedule[j][b] > peak) peak = rate_schedule[j][b];
      end
      return peak;
    endfunction

    // factors of the rate frame that holds coarse time t, drawn when the frame changes
    function void take_rate_frame(real t);
      longint frame;
      frame = longint'($floor(t)) >> knobs.rate_frame_log2;
      if (frame == rate_frame) return;
      rate_frame = frame;
      foreach (rate_factor[b]) begin
        if (rate_schedule.size() > 0) begin
          rate_factor[b] = rate_schedule[frame % rate_schedule.size()][b];
        end else begin
          rate_factor[b] = 1.0 + knobs.rate_spread * (2.0 * uniform() - 1.0);
        end
      end
      rate_history[frame] = rate_factor;
    endfunction

    int sector_table[NUM_IMPORTS];

    function int sector_of(int imp);
      return sector_table[imp];
    endfunction

    function void start_at(longint unsigned now);
      next_local = real'(now) + exp_gap(100.0);
      foreach (next_import[i]) next_import[i] = real'(now) + exp_gap(200.0);
    endfunction

    // ---- ADC samples at one strobe --------------------------------------------

    // A flagged strobe gets a TDC hit at its own coarse time less MATCH_OFFSET, and
    // optionally a partner on import 0, so its trigger ends as a single or a pair.
    function void render_forced(int b, longint unsigned now, ref int raw[NUM_LANES]);
      forced_t   f;
      tdc_word_t w;
      f = forced[b].pop_front();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        pedestal[4*b+c] += real'(f.pedestal_step);
        raw[4*b+c] = int'($floor(pedestal[4*b+c] + 0.5)) + f.excess[c];
        if (raw[4*b+c] < 0) raw[4*b+c] = 0;
        if (raw[4*b+c] > 4095) raw[4*b+c] = 4095;
      end
      if (f.hit) begin
        w.word = {3'(b), 7'(40), 22'(now - 4)};
        w.due  = now + 3;
        tdc_q.push_back(w);
        photons++;
      end
      if (f.partner) begin
        add_remote(0, sector_of(0), (((now - 3) & COARSE_MASK) << FRAC_W) + 500, 505.0);
      end
    endfunction

    function void render(longint unsigned now, ref int raw[NUM_LANES]);
      real value;
      real dt;
      real ped;
      strobe_phase = longint'(now & 3);
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        while (pulses[b].size() > 0 &&
               time_diff((now << FRAC_W) & TIME_MASK, pulses[b][0].t_fx) > 4096 * 400) begin
          void'(pulses[b].pop_front());
        end
        if (forced[b].size() > 0) begin
          render_forced(b, now, raw);
          continue;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          ped = pedestal[4*b+c];
          if (noise_on) begin
            ped += knobs.drift_codes * $sin(TWO_PI * real'(now % 64'd36000) / drift_period +
                                            phase[4*b+c]);
          end
          value = ped;
          foreach (pulses[b][k]) begin
            dt = real'(time_diff((now << FRAC_W) & TIME_MASK, pulses[b][k].t_fx)) / 16384.0;
            value += pulses[b][k].amp[c] * shape(dt);
          end
          if (noise_on) value += knobs.noise_sigma * gaussian();
          raw[4*b+c] = int'($floor(value + 0.5));
          if (raw[4*b+c] < 0) raw[4*b+c] = 0;
          if (raw[4*b+c] > 4095) raw[4*b+c] = 4095;
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ADC lanes, one strobe every fourth clock
  // ---------------------------------------------------------------------------
  class brg_adc_agent;
    vif_t            vif;
    brg_scanner      scanner;
    brg_chain_model  model;
    bit              enable;
    int              strobes;
    bit              inject_close;

    // Scheduled strobes: each queued gap, in clocks, places the next strobe after the
    // one before it, and with the queue empty the strobes fall on every fourth clock
    // again. Strobes are then driven in reset as well. The agent applies the accept
    // rule itself and gives the model only the strobes the block takes. A strobe it
    // expects to be ignored carries full-scale samples, which would trigger every block.
    bit              scheduled;
    int              gaps[$];
    int              ignored;
    int              ignored_in_reset;
    longint unsigned last_drive;
    longint unsigned last_accept;
    bit              accept_seen;
    bit              expect_ignored;

    function new(vif_t vif, brg_scanner scanner, brg_chain_model model);
      this.vif     = vif;
      this.scanner = scanner;
      this.model   = model;
    endfunction

    task run();
      int raw[NUM_LANES];
      bit [NUM_LANES*ADC_W-1:0] data;
      longint unsigned coarse;
      bit pending;
      forever begin
        @(posedge vif.clk);
        if (scheduled) begin
          scheduled_edge(pending, raw, coarse);
          continue;
        end

        // the strobe driven at the last edge is taken at this one
        if (pending && vif.rst_n === 1'b1) model.strobe(raw, coarse, vif.run);
        pending = 0;
        vif.adc_strobe <= 1'b0;
        if (enable && vif.rst_n === 1'b1 && (vif.cycle % 4) == 3) begin
          coarse = (vif.now + 1) & COARSE_MASK;
          scanner.render(coarse, raw);
          foreach (raw[l]) data[l*ADC_W+:ADC_W] = ADC_W'(raw[l]);
          vif.adc_strobe <= 1'b1;
          vif.adc_data   <= data;
          pending = 1;
          strobes++;
        end
      end
    endtask

    // One edge of the scheduled mode. rst_n as read here is its value in the clock that
    // just ended, which is the clock of the strobe driven at the previous edge.
    task scheduled_edge(ref bit pending, ref int raw[NUM_LANES], ref longint unsigned coarse);
      bit [NUM_LANES*ADC_W-1:0] data;
      bit due;
      if (vif.rst_n !== 1'b1) accept_seen = 0;
      if (pending) begin
        if (vif.rst_n !== 1'b1) ignored_in_reset++;
        else if (expect_ignored) ignored++;
        else model.strobe(raw, coarse, vif.run);
      end
      pending = 0;
      vif.adc_strobe <= 1'b0;
      if (!enable) return;
      if (gaps.size() > 0) due = vif.cycle - last_drive >= longint'(gaps[0]);
      else due = (vif.cycle % 4) == 3 && vif.cycle - last_drive >= 4;
      if (!due) return;
      if (gaps.size() > 0) void'(gaps.pop_front());
      last_drive = vif.cycle;
      expect_ignored = accept_seen && vif.cycle - last_accept < 4;
      coarse = (vif.now + 1) & COARSE_MASK;
      if (expect_ignored) begin
        data = '1;
      end else begin
        scanner.render(coarse, raw);
        foreach (raw[l]) data[l*ADC_W+:ADC_W] = ADC_W'(raw[l]);
        last_accept = vif.cycle;
        accept_seen = 1;
      end
      vif.adc_strobe <= 1'b1;
      vif.adc_data   <= data;
      pending = 1;
      strobes++;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TDC words, at most one per clock
  // ---------------------------------------------------------------------------
  class brg_tdc_agent;
    vif_t           vif;
    brg_scanner     scanner;
    brg_chain_model model;
    bit             enable;
    int             words;

    function new(vif_t vif, brg_scanner scanner, brg_chain_model model);
      this.vif     = vif;
      this.scanner = scanner;
      this.model   = model;
    endfunction

    task run();
      longint unsigned next_now;
      bit [31:0] word;
      bit pending;
      int pick;
      forever begin
        @(posedge vif.clk);
        if (pending && vif.rst_n === 1'b1) model.hit(word, next_now, vif.run);
        pending = 0;
        vif.tdc_valid <= 1'b0;
        next_now = (vif.now + 1) & COARSE_MASK;
        if (!enable || vif.rst_n !== 1'b1) continue;
        pick = -1;
        foreach (scanner.tdc_q[i]) begin
          if (coarse_diff(next_now, scanner.tdc_q[i].due) >= 0) begin
            if (pick < 0 || coarse_diff(scanner.tdc_q[i].due, scanner.tdc_q[pick].due) < 0) begin
              pick = i;
            end
          end
        end
        if (pick >= 0) begin
          word = scanner.tdc_q[pick].word;
          vif.tdc_valid <= 1'b1;
          vif.tdc_word  <= word;
          scanner.tdc_q.delete(pick);
          pending = 1;
          words++;
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Import link: a remote sector's sorted singles and watermarks
  // ---------------------------------------------------------------------------
  class brg_import_agent;
    vif_t            vif;
    brg_scanner      scanner;
    brg_chain_model  model;
    int              index;
    int              sector;
    bit              enable;
    int              link_delay;
    int              wm_cadence;
    longint          silent_from;
    longint          silent_until;
    int              error_percent;
    int              disorder_percent;
    bit [LINK_W-1:0] late_q[$];
    bit              sending_late;
    bit              disordered;
    int              disorder_sent;
    longint unsigned last_beat;
    bit              sent_any;
    int              beats;
    int              singles;
    int              watermarks;
    int              errors_sent;
    int              since_wm;
    bit              hold_external;

    function new(vif_t vif, brg_scanner scanner, brg_chain_model model, int index);
      this.vif     = vif;
      this.scanner = scanner;
      this.model   = model;
      this.index   = index;
      link_delay   = 1300;
      wm_cadence   = 256;
      silent_from  = -1;
      silent_until = -1;
    endfunction

    function bit [LINK_W-1:0] beat(bit [1:0] kind, longint unsigned ts, int crystal, int energy,
                                   int layer = 0);
      bit [LINK_W-1:0] data;
      data = '0;
      data[LINK_TYPE_LSB+:2] = kind;
      data[LINK_SECTOR_LSB+:SECTOR_W] = SECTOR_W'(sector);
      if (kind == LINK_SINGLE) begin
        data[LINK_LAYER_BIT]              = layer[0];
        data[LINK_ENERGY_LSB+:ENERGY_W]   = ENERGY_W'(energy);
        data[LINK_CRYSTAL_LSB+:CRYSTAL_W] = CRYSTAL_W'(crystal);
      end
      data[TIME_W-1:0] = TIME_W'(ts);
      return data;
    endfunction

    // the next beat the link offers, if any
    function bit next_beat(longint unsigned now, output bit [LINK_W-1:0] data);
      longint unsigned horizon;
      int pick;
      horizon = ((now - longint'(link_delay)) << FRAC_W) & TIME_MASK;
      if (silent_from >= 0 && longint'(vif.cycle) >= silent_from &&
          longint'(vif.cycle) < silent_until) begin
        return 0;
      end
      if (late_q.size() > 0) begin
        data = late_q.pop_front();
        sending_late = 1;
        return 1;
      end
      sending_late = 0;
      disordered = 0;
      pick = -1;
      foreach (scanner.remote_q[index][i]) begin
        if (time_diff(horizon, scanner.remote_q[index][i].ts) >= 0) begin
          if (pick < 0 || time_diff(scanner.remote_q[index][i].ts,
                                    scanner.remote_q[index][pick].ts) < 0) begin
            pick = i;
          end
        end
      end
      if (pick >= 0) begin
        if (error_percent > 0 && $urandom_range(0, 99) < error_percent) begin
          // an invalid beat type, counted by the block as an order error
          data = beat(2'b11, scanner.remote_q[index][pick].ts, 0, 0);
          errors_sent++;
          return 1;
        end
        if (sent_any && disorder_percent > 0 && $urandom_range(0, 99) < disorder_percent) begin
          // a single older than this link's previous beat, counted as an order error
          data = beat(LINK_SINGLE, (last_beat - $urandom_range(1, 8000)) & TIME_MASK,
                      (sector << 11) | int'($urandom_range(0, 2047)), 12000,
                      scanner.knobs.two_layer ? int'($urandom_range(0, 1)) : 0);
          disorder_sent++;
          disordered = 1;
          return 1;
        end
        data = beat(LINK_SINGLE, scanner.remote_q[index][pick].ts,
                    scanner.remote_q[index][pick].crystal, scanner.remote_q[index][pick].energy,
                    scanner.remote_q[index][pick].layer);
        scanner.remote_q[index].delete(pick);
        return 1;
      end
      if (since_wm >= wm_cadence && (!sent_any || time_diff(horizon, last_beat) > 0)) begin
        data = beat(LINK_WATERMARK, horizon, 0, 0);
        return 1;
      end
      return 0;
    endfunction

    task run();
      bit [LINK_W-1:0] data;
      bit              holding;
      forever begin
        @(posedge vif.clk);
        since_wm++;
        if (hold_external) begin
          holding = 0;
          continue;
        end
        if (vif.rst_n !== 1'b1) begin
          holding = 0;
          vif.s_imp_tvalid[index] <= 1'b0;
          continue;
        end
        if (holding && vif.s_imp_tready[index] === 1'b1 && sending_late) begin
          model.import_late(index, data, vif.run);
          beats++;
          holding = 0;
        end else if (holding && vif.s_imp_tready[index] === 1'b1) begin
          model.import_beat(index, data, vif.run);
          beats++;
          if (data[LINK_TYPE_LSB+:2] == LINK_SINGLE) singles++;
          if (data[LINK_TYPE_LSB+:2] == LINK_WATERMARK) begin
            watermarks++;
            since_wm = 0;
          end
          if (data[LINK_TYPE_LSB+:2] inside {LINK_SINGLE, LINK_WATERMARK} && !disordered) begin
            last_beat = longint'(data[TIME_W-1:0]);
            sent_any  = 1;
          end
          holding = 0;
        end
        if (!holding && enable) holding = next_beat((vif.now + 1) & COARSE_MASK, data);
        vif.s_imp_tvalid[index] <= holding;
        if (holding) vif.s_imp_tdata[index*LINK_W+:LINK_W] <= data;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-Stream sink with random backpressure
  // ---------------------------------------------------------------------------
  class brg_lm_monitor;
    vif_t            vif;
    int              ready_percent;
    bit [LM_W-1:0]   words[$];
    longint unsigned nows[$];
    longint unsigned cycles[$];

    // last clock of every reset, so that a decoder of the stream can restart
    longint unsigned reset_cycles[$];

    // Live-time and randoms words again on their own, cleared by reset. live_all holds
    // them as they left the port. live_words keeps the release 1.5 view for the older
    // live-time tests, which expect a zero window field in the header and no randoms
    // words, so it clears the field and leaves the randoms words out.
    bit [LM_W-1:0]   live_all[$];
    longint unsigned live_all_nows[$];
    bit [LM_W-1:0]   live_words[$];
    longint unsigned live_nows[$];

    function new(vif_t vif);
      this.vif      = vif;
      ready_percent = 100;
    endfunction

    static function bit is_live(bit [LM_W-1:0] w);
      return w[63:62] == LM_TAG && w[61:58] inside {TAG_FRAME, TAG_DEAD, TAG_PAIR, TAG_RANDOMS};
    endfunction

    static function bit [LM_W-1:0] without_window(bit [LM_W-1:0] w);
      if (w[61:58] == TAG_FRAME && !w[LT_TRAILER_BIT]) w[LT_WINDOW_LSB+:LT_WINDOW_W] = '0;
      return w;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (reset_cycles.size() == 0 || reset_cycles[$] != vif.cycle - 1) begin
            reset_cycles.push_back(vif.cycle);
          end else begin
            reset_cycles[$] = vif.cycle;
          end
          live_all.delete();
          live_all_nows.delete();
          live_words.delete();
          live_nows.delete();
        end else if (vif.m_lm_tvalid === 1'b1 && vif.m_lm_tready === 1'b1) begin
          words.push_back(vif.m_lm_tdata);
          nows.push_back(vif.now);
          cycles.push_back(vif.cycle);
          if (is_live(vif.m_lm_tdata)) begin
            live_all.push_back(vif.m_lm_tdata);
            live_all_nows.push_back(vif.now);
          end
          if (is_live(vif.m_lm_tdata) && vif.m_lm_tdata[61:58] != TAG_RANDOMS) begin
            live_words.push_back(without_window(vif.m_lm_tdata));
            live_nows.push_back(vif.now);
          end
        end
        vif.m_lm_tready <= ($urandom_range(0, 99) < ready_percent);
      end
    endtask
  endclass

  class brg_export_monitor;
    vif_t             vif;
    int               ready_percent;
    bit [LINK_W-1:0]  beats[$];
    longint unsigned  nows[$];

    function new(vif_t vif);
      this.vif      = vif;
      ready_percent = 100;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.m_exp_tvalid === 1'b1 && vif.m_exp_tready === 1'b1) begin
          beats.push_back(vif.m_exp_tdata);
          nows.push_back(vif.now);
        end
        vif.m_exp_tready <= ($urandom_range(0, 99) < ready_percent);
      end
    endtask
  endclass

endpackage
