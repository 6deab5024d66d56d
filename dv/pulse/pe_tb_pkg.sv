// =============================================================================
// pe_tb_pkg.sv : pulse engine reference model and scoreboard
// =============================================================================

package pe_tb_pkg;
  import brg_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants of the specification
  // ---------------------------------------------------------------------------
  localparam int STORE_SAMPLES = 512;
  localparam int MIN_STEPS     = 5;
  localparam int LANES         = 4;

  typedef int lanes_t[LANES];

  // ---------------------------------------------------------------------------
  // Kernel slot
  // ---------------------------------------------------------------------------
  class pe_kernel;
    int ktype;
    int taps;
    int outputs;
    int offset;
    int shift;
    int sumh;
    int coef[MAX_TAPS];

    function int stored_taps();
      if (ktype == int'(KERNEL_SYMMETRIC) || ktype == int'(KERNEL_ANTISYMMETRIC)) begin
        return (taps + 1) / 2;
      end
      return taps;
    endfunction

    // taps h[0..m-1] of y[c] = sum h[k] x[c-k]
    function void expand(output int h[MAX_TAPS]);
      foreach (h[k]) h[k] = 0;
      if (ktype == int'(KERNEL_SYMMETRIC)) begin
        for (int k = 0; k < (taps + 1) / 2; k++) begin
          h[k] = coef[k];
          h[taps-1-k] = coef[k];
        end
      end else if (ktype == int'(KERNEL_ANTISYMMETRIC)) begin
        for (int k = 0; k < taps / 2; k++) begin
          h[k] = coef[k];
          h[taps-1-k] = -coef[k];
        end
      end else begin
        for (int k = 0; k < taps; k++) h[k] = coef[k];
      end
    endfunction

    function int expanded_sum();
      int h[MAX_TAPS];
      int total = 0;
      expand(h);
      for (int k = 0; k < taps; k++) total += h[k];
      return total;
    endfunction

    function logic [31:0] word0();
      logic [1:0] nout_code;
      nout_code = (outputs == 1) ? 2'd0 : (outputs == 2) ? 2'd1 : 2'd2;
      return {11'd0, 5'(shift), 1'b0, nout_code, 6'(offset), 5'(taps - 1), 2'(ktype)};
    endfunction

    // worst-case service, in clocks, of the stale rule
    function int service_clocks();
      int per_output;
      int steps;
      per_output = (ktype == int'(KERNEL_GENERAL)) ? taps : (taps + 1) / 2;
      steps = per_output * outputs;
      if (steps < MIN_STEPS) steps = MIN_STEPS;
      return steps + (steps + 2) / 3 + 1;
    endfunction

    function void randomize_coefs(int span);
      foreach (coef[k]) coef[k] = 0;
      for (int k = 0; k < stored_taps(); k++) begin
        coef[k] = $urandom_range(2 * span) - span;
      end
      sumh = expanded_sum();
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
    bit          dropped;
    bit          pileup;
    pe_kernel    kernel;
    longint      ready_write;
    bit          ready_seen;
  endclass

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  class pe_model;
    int     samples[longint][NUM_BLOCKS][LANES];
    longint first_sample;
    longint last_sample;
    bit     any_written;

    function void reset();
      samples.delete();
      any_written = 0;
    endfunction

    function void write(longint sample, int values[NUM_BLOCKS][LANES]);
      samples[sample] = values;
      if (!any_written) first_sample = sample;
      any_written = 1;
      last_sample = sample;
      if (samples.exists(sample - 2 * STORE_SAMPLES)) samples.delete(sample - 2 * STORE_SAMPLES);
    endfunction

    function longint oldest(pe_trigger trig);
      return trig.sample + trig.kernel.offset - trig.kernel.taps + 1;
    endfunction

    function longint newest(pe_trigger trig);
      return trig.sample + trig.kernel.offset + trig.kernel.outputs - 1;
    endfunction

    // stale when started with the store written through sample 'written'
    function bit stale_at(pe_trigger trig, longint written);
      longint age;
      int     quarters;
      if (oldest(trig) < first_sample) return 1;
      age      = written - oldest(trig);
      quarters = (trig.kernel.service_clocks() + 3) / 4;
      return (age + quarters + 1) >= STORE_SAMPLES;
    endfunction

    function void filter(pe_trigger trig, output lanes_t result);
      int     h[MAX_TAPS];
      longint sum[4][LANES];
      longint total;
      longint best_total;
      int     best;
      pe_kernel kern;
      kern = trig.kernel;
      kern.expand(h);
      best = 0;
      for (int j = 0; j < kern.outputs; j++) begin
        longint centre = trig.sample + kern.offset + j;
        total = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          sum[j][lane] = 0;
          for (int k = 0; k < kern.taps; k++) begin
            sum[j][lane] += longint'(h[k]) * longint'(samples[centre-k][trig.block][lane]);
          end
          total += sum[j][lane];
        end
        if (j == 0 || total > best_total) begin
          best_total = total;
          best = j;
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        longint value;
        value = (sum[best][lane] <<< 4) - longint'(trig.baseline[lane] - 32768) * longint'(kern.sumh);
        value = value >>> (4 + kern.shift);
        if (value < 0) value = 0;
        if (value > 65535) value = 65535;
        result[lane] = int'(value);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard, records in queue order
  // ---------------------------------------------------------------------------
  class pe_scoreboard;
    pe_model   model;
    pe_trigger expected[$];
    pe_trigger waiting[$];
    int        errors;
    int        ok_count;
    int        stale_count;
    int        pileup_count;
    int        drop_count;
    int        checked;
    bit        verbose;

    function new(pe_model model_handle);
      model = model_handle;
    endfunction

    function void reset();
      expected.delete();
      waiting.delete();
    endfunction

    function void fail(string text);
      errors++;
      $error("%s", text);
    endfunction

    // a queued trigger, with reject-both marking of the previous one of its block
    function void queued(pe_trigger trig, pe_trigger previous, bit reject_both);
      trig.pileup = trig.tail || trig.close;
      if (reject_both && trig.close && previous != null && !previous.dropped) begin
        previous.pileup = 1;
      end
      if (!trig.dropped) begin
        expected.push_back(trig);
        waiting.push_back(trig);
      end else begin
        drop_count++;
      end
    endfunction

    // note the write at which each waiting trigger could first start
    function void track(longint written, logic [NUM_BLOCKS-1:0][15:0] decided, int pileup_len);
      for (int i = waiting.size() - 1; i >= 0; i--) begin
        pe_trigger trig = waiting[i];
        logic [15:0] need_decided;
        logic [15:0] decided_ahead;
        need_decided  = trig.index + 16'(pileup_len) - 16'd1;
        decided_ahead = decided[trig.block] - need_decided;
        if (model.any_written && written >= model.newest(trig) && !decided_ahead[15]) begin
          trig.ready_write = written;
          trig.ready_seen  = 1;
          waiting.delete(i);
        end
      end
    endfunction

    function void observe(pe_event_t event_data, longint written);
      pe_trigger trig;
      lanes_t    lanes;
      string     where;
      checked++;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected record block %0d status %0d", event_data.block,
                       event_data.status));
        return;
      end
      trig  = expected.pop_front();
      where = $sformatf("block %0d sample %0d (%s)", trig.block, trig.sample,
                        trig.kernel.describe());
      if (event_data.block != BLOCK_W'(trig.block) || event_data.coarse != trig.coarse) begin
        fail($sformatf("record out of order: got block %0d coarse %0d, expected %s coarse %0d",
                       event_data.block, event_data.coarse, where, trig.coarse));
        return;
      end
      if (trig.pileup) begin
        if (event_data.status != EV_PILEUP) begin
          fail($sformatf("%s: status %0d, expected pile-up", where, event_data.status));
        end
        if (event_data.lane != '0) fail($sformatf("%s: pile-up record carries lanes", where));
        pileup_count++;
        return;
      end
      if (!trig.ready_seen) begin
        fail($sformatf("%s: record left before its window was ready", where));
        return;
      end
      if (event_data.status == EV_STALE) begin
        if (!model.stale_at(trig, written)) begin
          fail($sformatf("%s: stale, but the window is intact even now (written %0d)", where,
                         written));
        end
        if (event_data.lane != '0) fail($sformatf("%s: stale record carries lanes", where));
        stale_count++;
        return;
      end
      if (event_data.status != EV_OK) begin
        fail($sformatf("%s: status %0d, expected ok or stale", where, event_data.status));
        return;
      end
      if (model.stale_at(trig, trig.ready_write)) begin
        fail($sformatf("%s: ok, but stale already when ready (written %0d)", where,
                       trig.ready_write));
        return;
      end
      model.filter(trig, lanes);
      for (int lane = 0; lane < LANES; lane++) begin
        if (int'(event_data.lane[lane]) != lanes[lane]) begin
          fail($sformatf("%s: lane %0d got %0d expected %0d", where, lane, event_data.lane[lane],
                         lanes[lane]));
        end
      end
      if (verbose) $display("ok %s lanes %p", where, lanes);
      ok_count++;
    endfunction
  endclass

endpackage
