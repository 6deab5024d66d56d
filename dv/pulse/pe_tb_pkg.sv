// =============================================================================
// pe_tb_pkg.sv : pulse engine stimulus records and scoreboard
// =============================================================================

package pe_tb_pkg;
  import brg_pkg::*;
  import brg_model_pkg::*;

  localparam int LANES         = NUM_CHANNELS;
  localparam int QUEUE_DEPTH   = 16;
  localparam int LANE_TOP      = (1 << LANE_E_W) - 1;
  localparam int FRAC_MASK     = (1 << LANE_FRAC_W) - 1;
  localparam int BASELINE_ZERO = 1 << (BASELINE_W - 1);

  typedef int lanes_t[LANES];

  // ---------------------------------------------------------------------------
  // Kernel slot as the test writes it
  // ---------------------------------------------------------------------------
  class pe_kernel;
    int ktype;
    int taps;
    int outputs;
    int offset;
    int shift;
    int sumh;
    int coef[MAX_TAPS];

    static brg_model_cfg scratch;

    function int stored_taps();
      if (ktype == int'(KERNEL_SYMMETRIC) || ktype == int'(KERNEL_ANTISYMMETRIC)) begin
        return (taps + 1) / 2;
      end
      return taps;
    endfunction

    function logic [31:0] word0();
      logic [1:0] nout_code;
      nout_code = (outputs == 1) ? 2'd0 : (outputs == 2) ? 2'd1 : 2'd2;
      return {11'd0, 5'(shift), 1'b0, nout_code, 6'(offset), 5'(taps - 1), 2'(ktype)};
    endfunction

    // SUMH as software programs it, the model's sum of the expanded taps
    function void program_sumh();
      scratch.desc0[0] = int'(word0());
      foreach (coef[k]) scratch.coef[0][k] = coef[k];
      sumh = scratch.tap_sum(0);
    endfunction

    function void randomize_coefs(int span);
      foreach (coef[k]) coef[k] = 0;
      for (int k = 0; k < stored_taps(); k++) begin
        coef[k] = $urandom_range(2 * span) - span;
      end
      program_sumh();
    endfunction

    function string describe();
      return $sformatf("type %0d m %0d N %0d offset %0d shift %0d", ktype, taps, outputs, offset,
                       shift);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Trigger as the ingest sent it
  // ---------------------------------------------------------------------------
  class pe_trigger;
    int          block;
    longint      sample;
    logic [15:0] index;
    coarse_t     coarse;
    int          baseline[LANES];
    bit          tail;
    bit          close;
    pe_kernel    kernel;
    longint      ready_write;
    bit          ready_seen;

    function m_trig_t record();
      m_trig_t trig;
      trig.block  = block;
      trig.index  = sample;
      trig.coarse = longint'(coarse);
      foreach (trig.baseline[c]) trig.baseline[c] = baseline[c];
      trig.tail  = tail;
      trig.close = close;
      trig.id    = 0;
      return trig;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard, records in queue order against the block model
  // ---------------------------------------------------------------------------
  class pe_scoreboard;
    brg_pulse_unit_model model;
    pe_trigger           expected[$];
    pe_trigger           waiting[$];
    int                  errors;
    int                  ok_count;
    int                  stale_count;
    int                  pileup_count;
    int                  drop_count;
    int                  checked;
    int                  model_events;
    int                  model_stale;
    int                  model_pileups;
    int                  model_queue_ovf;
    int                  fractions_nonzero;
    int                  fractions_low;
    int                  fractions_high;
    int                  fractions_both;
    int                  lanes_below_one;
    int                  lanes_at_top;
    bit                  verbose;

    function new(brg_pulse_unit_model model_handle);
      model = model_handle;
    endfunction

    // the model restarts with the unit, its counts carry over
    function void reset();
      model_events    += model.events;
      model_stale     += model.stale;
      model_pileups   += model.pileups;
      model_queue_ovf += model.queue_ovf;
      model.clear();
      expected.delete();
      waiting.delete();
    endfunction

    function int events_total();
      return model_events + model.events;
    endfunction

    function int stale_total();
      return model_stale + model.stale;
    endfunction

    function int pileups_total();
      return model_pileups + model.pileups;
    endfunction

    function int queue_ovf_total();
      return model_queue_ovf + model.queue_ovf;
    endfunction

    function void fail(string text);
      errors++;
      $error("%s", text);
    endfunction

    // Sum of the eight bits below each corrected lane of the chosen output.
    // A clamped lane gives none, and the counts note clamps that drop bits and
    // lanes at either edge of the range that keep them.
    function int fraction_sum(m_event_t ev);
      int     slot;
      int     scale;
      int     total;
      bit     low;
      bit     high;
      longint acc;
      longint x;
      longint whole;
      longint frac;
      slot  = model.cfg.block_kernel[ev.block];
      scale = BASE_FRAC_W + model.cfg.kernel_shift(slot);
      total = 0;
      low   = 0;
      high  = 0;
      for (int c = 0; c < LANES; c++) begin
        acc = 0;
        for (int k = 0; k < model.cfg.kernel_len(slot); k++) begin
          acc += longint'(model.cfg.tap(slot, k)) * longint'(model.ingest.stored(
              ev.trig.index + model.cfg.kernel_offset(slot) + ev.peak - k, LANES * ev.block + c));
        end
        x = (acc <<< BASE_FRAC_W) - longint'(ev.trig.baseline[c] - BASELINE_ZERO) *
            longint'(model.cfg.sumh[slot]);
        whole = x >>> scale;
        frac  = ((x <<< LANE_FRAC_W) >>> scale) & FRAC_MASK;
        if (whole < 0 || whole > LANE_TOP) begin
          if (frac != 0 && whole < 0) low = 1;
          if (frac != 0 && whole > LANE_TOP) high = 1;
          frac = 0;
        end
        if (frac != 0 && whole == 0) lanes_below_one++;
        if (frac != 0 && whole == LANE_TOP) lanes_at_top++;
        total += int'(frac);
      end
      fractions_low += int'(low);
      fractions_high += int'(high);
      fractions_both += int'(low && high);
      return total;
    endfunction

    // a trigger the queue took or dropped in this clock
    function void queued(pe_trigger trig, bit dropped);
      if (dropped && model.queue.size() < QUEUE_DEPTH) begin
        fail($sformatf("block %0d sample %0d dropped with %0d records in the queue", trig.block,
                       trig.sample, model.queue.size()));
      end
      model.enter(trig.record(), dropped);
      if (!dropped) begin
        expected.push_back(trig);
        waiting.push_back(trig);
      end else begin
        drop_count++;
      end
    endfunction

    // note the write at which each waiting trigger could first start
    function void track(longint written, longint decided[NUM_BLOCKS]);
      for (int i = waiting.size() - 1; i >= 0; i--) begin
        pe_trigger trig = waiting[i];
        m_trig_t   record = trig.record();
        if (model.can_start(record, written, decided[trig.block])) begin
          trig.ready_write = written;
          trig.ready_seen  = 1;
          waiting.delete(i);
        end
      end
    endfunction

    function void observe(pe_event_t event_data, longint written);
      pe_trigger  trig;
      m_trig_t    record;
      ev_status_e status;
      m_event_t   predicted;
      string      where;
      int         expected_frac;
      checked++;
      if (expected.size() == 0 || !model.head(record, status)) begin
        fail($sformatf("unexpected record block %0d status %0d", event_data.block,
                       event_data.status));
        return;
      end
      trig  = expected.pop_front();
      where = $sformatf("block %0d sample %0d (%s)", trig.block, trig.sample,
                        trig.kernel.describe());
      if (event_data.block != BLOCK_W'(record.block)
          || event_data.coarse != coarse_t'(record.coarse)) begin
        fail($sformatf("record out of order: got block %0d coarse %0d, expected %s coarse %0d",
                       event_data.block, event_data.coarse, where, record.coarse));
        void'(model.leave(0));
        return;
      end

      // pile-up
      if (status == EV_PILEUP) begin
        predicted = model.leave(0);
        if (event_data.status != EV_PILEUP) begin
          fail($sformatf("%s: status %0d, expected pile-up", where, event_data.status));
        end
        if (event_data.lane != '0) fail($sformatf("%s: pile-up record carries lanes", where));
        if (event_data.frac_sum != '0) begin
          fail($sformatf("%s: pile-up record carries fraction sum %0d", where, event_data.frac_sum));
        end
        pileup_count++;
        return;
      end
      if (!trig.ready_seen) begin
        fail($sformatf("%s: record left before its window was ready", where));
        void'(model.leave(event_data.status == EV_STALE));
        return;
      end

      // stale
      if (event_data.status == EV_STALE) begin
        if (!model.stale_at(record, written)) begin
          fail($sformatf("%s: stale, but the window is intact even now (written %0d)", where,
                         written));
        end
        predicted = model.leave(1);
        if (event_data.lane != '0) fail($sformatf("%s: stale record carries lanes", where));
        if (event_data.frac_sum != '0) begin
          fail($sformatf("%s: stale record carries fraction sum %0d", where, event_data.frac_sum));
        end
        stale_count++;
        return;
      end
      if (event_data.status != EV_OK) begin
        fail($sformatf("%s: status %0d, expected ok or stale", where, event_data.status));
        void'(model.leave(0));
        return;
      end
      if (model.stale_at(record, trig.ready_write)) begin
        fail($sformatf("%s: ok, but stale already when ready (written %0d)", where,
                       trig.ready_write));
        void'(model.leave(1));
        return;
      end

      // ok
      predicted = model.leave(0);
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'(event_data.lane[lane]) != predicted.lane[lane]) begin
          fail($sformatf("%s: lane %0d got %0d expected %0d", where, lane, event_data.lane[lane],
                         predicted.lane[lane]));
        end
      end
      expected_frac = fraction_sum(predicted);
      if (int'(event_data.frac_sum) != expected_frac) begin
        fail($sformatf("%s: fraction sum got %0d expected %0d", where, event_data.frac_sum,
                       expected_frac));
      end
      if (expected_frac != 0) fractions_nonzero++;
      if (verbose) $display("ok %s lanes %p fraction sum %0d", where, predicted.lane, expected_frac);
      ok_count++;
    endfunction
  endclass

endpackage
