// =============================================================================
// brg_coinc_delay.sv : delayed stream for the randoms comparator
// =============================================================================

module brg_coinc_delay
  import brg_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cg_open,
    input  logic                        test_cg_en,
    input  logic                        clear,
    input  logic                        enable,
    input  logic     [     DELAY_W-1:0] delay_offset,
    input  logic                        beat_valid,
    input  mbeat_t                      beat,
    output logic                        out_valid,
    output mbeat_t                      out_beat,
    output cnt_inc_t                    inc_drop,
    output logic     [DELAY_HELD_W-1:0] held,
    output logic                        busy,
    output logic                        wake
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LOCAL_DEPTH = 32;
  localparam int IMPORT_DEPTH = 16;
  localparam int LOCAL_W = $bits(single_t);
  localparam int IMPORT_BEAT_W = $bits(mbeat_t);

  typedef enum logic {
    PHASE_SELECT = 1'b0,
    PHASE_EMIT   = 1'b1
  } phase_e;

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  logic   data_clk;
  logic   flush;
  logic   in_valid;
  mbeat_t in_beat;
  time_t  shifted_time;

  // Every control flop empties in the clock in which the path stops, so that
  // what it held is exactly what the flush count sees.
  assign flush = clear || !enable;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= beat_valid && enable;
    end
  end

  always_ff @(posedge data_clk) begin
    if (beat_valid && enable) begin
      in_beat <= beat;
    end
  end

  assign shifted_time = {
    in_beat.single.ts[TIME_W-1:FRAC_W] + COARSE_W'(delay_offset), in_beat.single.ts[FRAC_W-1:0]
  };

  // ---------------------------------------------------------------------------
  // Delay FIFO for local singles, queue for import singles
  // ---------------------------------------------------------------------------
  logic                                 local_push;
  logic                                 local_pop;
  logic                                 local_full;
  logic                                 local_empty;
  single_t                              local_in;
  single_t                              local_head;
  logic    [ $clog2(LOCAL_DEPTH+1)-1:0] local_count;
  logic                                 import_push;
  logic                                 import_pop;
  logic                                 import_full;
  logic                                 import_empty;
  mbeat_t                               import_head;
  logic    [$clog2(IMPORT_DEPTH+1)-1:0] import_count;

  assign local_push       = in_valid && !in_beat.wm && (in_beat.origin == '0);
  assign import_push      = in_valid && !in_beat.wm && (in_beat.origin != '0);
  assign local_in.ts      = shifted_time;
  assign local_in.crystal = in_beat.single.crystal;
  assign local_in.layer   = in_beat.single.layer;
  assign local_in.energy  = in_beat.single.energy;

  // The unit gate opens for every merged beat, so each FIFO has its own gate
  // that opens only for a push, a pop, reset or a flush of a non-empty FIFO.
  // The flush is held while the path is off, and an empty FIFO needs none.
  logic local_clk;
  logic import_clk;

  brg_clock_gate u_local_gate (
      .clk        (clk),
      .enable     (local_push || local_pop || (flush && !local_empty) || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (local_clk)
  );

  brg_clock_gate u_import_gate (
      .clk        (clk),
      .enable     (import_push || import_pop || (flush && !import_empty) || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (import_clk)
  );

  brg_fifo #(
      .DEPTH(LOCAL_DEPTH),
      .WIDTH(LOCAL_W)
  ) u_local_fifo (
      .clk      (local_clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (local_push && !local_full),
      .push_data(local_in),
      .full     (local_full),
      .pop      (local_pop),
      .pop_data (local_head),
      .empty    (local_empty),
      .count    (local_count)
  );

  brg_fifo #(
      .DEPTH(IMPORT_DEPTH),
      .WIDTH(IMPORT_BEAT_W)
  ) u_import_fifo (
      .clk      (import_clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (import_push && !import_full),
      .push_data(in_beat),
      .full     (import_full),
      .pop      (import_pop),
      .pop_data (import_head),
      .empty    (import_empty),
      .count    (import_count)
  );

  // one drop at most per clock
  logic drop_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= (local_push && local_full) || (import_push && import_full);
    end
  end

  assign inc_drop = cnt_inc_t'(drop_q);

  // ---------------------------------------------------------------------------
  // Frontiers of the two inputs
  // ---------------------------------------------------------------------------
  logic  front_valid;
  time_t local_front;
  time_t import_front;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      front_valid <= 1'b0;
    end else if (in_valid) begin
      front_valid <= 1'b1;
    end
  end

  always_ff @(posedge data_clk) begin
    if (in_valid) begin
      local_front  <= shifted_time;
      import_front <= in_beat.single.ts;
    end
  end

  // ---------------------------------------------------------------------------
  // Two-clock ordered merge
  // ---------------------------------------------------------------------------
  phase_e phase;
  logic   select_work;
  logic   select_load;
  logic   pending;
  time_t  local_time;
  time_t  import_time;
  logic   select_valid;
  logic   select_local;
  logic   select_single;
  time_t  select_time;
  time_t  select_other;
  logic   late_single;
  logic   last_valid;
  time_t  last_time;
  logic   emit_single;
  logic   emit_mark;

  assign local_time  = local_empty ? local_front : local_head.ts;
  assign import_time = import_empty ? import_front : import_head.single.ts;

  assign select_work = front_valid && (pending || !local_empty || !import_empty);
  assign select_load = (phase == PHASE_SELECT) && select_work;

  // The phase leaves SELECT only for work, so an idle merge carries no phase
  // across a shut unit gate.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase <= PHASE_SELECT;
    end else begin
      phase <= ((phase == PHASE_SELECT) && select_work) ? PHASE_EMIT : PHASE_SELECT;
    end
  end

  // Equal times go local first. The selection is read only in the emit
  // phase, which follows a select with work, so it loads only then.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      select_valid <= 1'b0;
    end else if (phase == PHASE_SELECT) begin
      select_valid <= select_work;
    end
  end

  always_ff @(posedge data_clk) begin
    if (select_load) begin
      select_local  <= time_le(local_time, import_time);
      select_single <= time_le(local_time, import_time) ? !local_empty : !import_empty;
      select_time   <= time_le(local_time, import_time) ? local_time : import_time;
      select_other  <= time_le(local_time, import_time) ? import_time : local_time;
    end
  end

  // A new frontier or a popped single leaves work for the next select.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= 1'b0;
    end else if (in_valid || emit_single) begin
      pending <= 1'b1;
    end else if (phase == PHASE_SELECT) begin
      pending <= 1'b0;
    end
  end

  // A single that reached the selected input after the select still goes
  // now when it is not later than the other input. Without this the slot
  // carries a watermark and the queues fall behind a dense burst.
  assign late_single = !select_single && (select_local ? !local_empty && time_le(
      local_head.ts, select_other
  ) : !import_empty && time_lt(
      import_head.single.ts, select_other
  ));
  assign emit_single = (phase == PHASE_EMIT) && select_valid && (select_single || late_single);
  assign emit_mark = (phase == PHASE_EMIT) && select_valid && !select_single && !late_single
                   && (!last_valid || time_lt(
      last_time, select_time
  ));
  assign local_pop = emit_single && select_local;
  assign import_pop = emit_single && !select_local;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      out_valid <= emit_single || emit_mark;
      if (emit_single || emit_mark) begin
        last_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge data_clk) begin
    if (emit_single || emit_mark) begin
      last_time <= emit_mark ? select_time : select_local ? local_head.ts : import_head.single.ts;
      out_beat  <= '0;
      if (emit_mark) begin
        out_beat.wm        <= 1'b1;
        out_beat.single.ts <= select_time;
      end else if (select_local) begin
        out_beat.single <= local_head;
      end else begin
        out_beat <= import_head;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data gate
  // ---------------------------------------------------------------------------
  // The beat, frontier, selection and output registers load in one clock
  // each per beat, so they take a gate of their own.
  brg_clock_gate u_data_gate (
      .clk        (clk),
      .enable     ((beat_valid && enable) || in_valid || select_load || emit_single || emit_mark
                   || !rst_n || cg_open),
      .test_enable(test_cg_en),
      .gclk       (data_clk)
  );

  // ---------------------------------------------------------------------------
  // Singles held
  // ---------------------------------------------------------------------------
  assign held = DELAY_HELD_W'(in_valid && !in_beat.wm) + DELAY_HELD_W'(local_count)
              + DELAY_HELD_W'(import_count) + DELAY_HELD_W'(out_valid && !out_beat.wm);

  assign busy = in_valid || pending || select_valid || out_valid || drop_q
              || (local_count != '0) || (import_count != '0);

  // A path turned off while idle still clears its frontier and last time in
  // one gated clock, as it would with the gate open.
  assign wake = busy || (flush && (front_valid || last_valid));

endmodule
