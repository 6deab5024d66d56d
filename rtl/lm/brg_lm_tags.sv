// =============================================================================
// brg_lm_tags.sv : time and gating tags in prompt order
// =============================================================================

module brg_lm_tags
  import brg_pkg::*;
(
    input  logic                         clk,
    input  logic                         gclk,
    input  logic                         rst_n,
    input  logic                         time_load,
    input  logic                         tag_enable,
    input  logic    [TAG_INTERVAL_W-1:0] tag_interval,
    input  logic                         gate_rise,
    input  logic                         gate_fall,
    input  coarse_t                      now,
    input  logic                         gate_in,
    input  logic                         wm_valid,
    input  coarse_t                      wm,
    // head of the prompt stage
    input  logic                         prompt_ready,
    input  coarse_t                      prompt_coarse,
    // order decisions and the words taken
    output logic                         take_prompt,
    output logic                         take_time,
    output logic                         take_gate,
    input  logic                         prompt_taken,
    input  logic                         time_taken,
    input  logic                         gate_taken,
    // held tags
    output coarse_t                      tag_time,
    output coarse_t                      gate_time,
    output logic                         gate_rising,
    // events for the counters and drop accounting
    output logic                         tag_due,
    output logic                         gate_event,
    output logic                         gate_tag_drop,
    output logic                         active,
    output logic                         pending
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SETTLE_CLOCKS = 3;
  localparam int SETTLE_W = 2;
  localparam int ORDER_SETTLE = 2;
  localparam int ORDER_SETTLE_W = 2;

  // ---------------------------------------------------------------------------
  // Gating input, on the free-running clock
  // ---------------------------------------------------------------------------
  logic                gate_sync;
  logic                gate_prev;
  logic [SETTLE_W-1:0] gate_settle;
  logic                gate_edge;

  brg_sync #(
      .WIDTH(1)
  ) u_gate_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(gate_in),
      .sync_out(gate_sync)
  );

  // The first edges after reset come from the synchronizer filling, not from
  // the input, so they are ignored.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_prev   <= 1'b0;
      gate_settle <= '0;
    end else begin
      gate_prev <= gate_sync;
      if (gate_settle != SETTLE_W'(SETTLE_CLOCKS)) begin
        gate_settle <= gate_settle + 1'b1;
      end
    end
  end

  assign gate_edge  = (gate_sync != gate_prev) && (gate_settle == SETTLE_W'(SETTLE_CLOCKS));
  assign gate_event = gate_edge && (gate_sync ? gate_rise : gate_fall);

  // ---------------------------------------------------------------------------
  // Prompt watermark
  // ---------------------------------------------------------------------------
  logic    wm_seen;
  coarse_t wm_coarse;
  logic    wm_moved;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      wm_seen <= 1'b0;
    end else begin
      wm_seen <= wm_valid;
    end
  end

  always_ff @(posedge gclk) begin
    if (wm_valid) begin
      wm_coarse <= wm;
    end
  end

  assign wm_moved = wm_valid && (!wm_seen || (wm != wm_coarse));

  // ---------------------------------------------------------------------------
  // Time tags
  // ---------------------------------------------------------------------------
  logic tag_armed;
  logic tag_arm;
  logic time_held;

  assign tag_arm = tag_enable && (tag_interval != '0) && !tag_armed && !time_held;
  assign tag_due = tag_enable && tag_armed && !time_held && !coarse_lt(now, tag_time);

  // The deadline register holds the tag time until the tag is written.
  // Clearing TAG_EN discards a held tag, and the next setting arms a fresh
  // deadline from now.
  always_ff @(posedge gclk) begin
    if (!rst_n || time_load) begin
      tag_armed <= 1'b0;
      time_held <= 1'b0;
    end else begin
      if (!tag_enable || (tag_interval == '0)) begin
        tag_armed <= 1'b0;
      end else if (tag_arm) begin
        tag_armed <= 1'b1;
      end
      if (!tag_enable) begin
        time_held <= 1'b0;
      end else if (tag_due) begin
        time_held <= 1'b1;
      end else if (time_taken) begin
        time_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (tag_arm) begin
      tag_time <= now + COARSE_W'(tag_interval);
    end else if (time_taken) begin
      tag_time <= tag_time + COARSE_W'(tag_interval);
    end
  end

  // ---------------------------------------------------------------------------
  // Gating tags
  // ---------------------------------------------------------------------------
  logic gate_held;

  assign gate_tag_drop = gate_event && gate_held && !gate_taken;

  always_ff @(posedge gclk) begin
    if (!rst_n || time_load) begin
      gate_held <= 1'b0;
    end else if (gate_event && (!gate_held || gate_taken)) begin
      gate_held <= 1'b1;
    end else if (gate_taken) begin
      gate_held <= 1'b0;
    end
  end

  always_ff @(posedge gclk) begin
    if (gate_event && (!gate_held || gate_taken)) begin
      gate_time   <= now;
      gate_rising <= gate_sync;
    end
  end

  // ---------------------------------------------------------------------------
  // Prompt order: pairs and tags by time
  // ---------------------------------------------------------------------------
  // The compares are registered, so a decision acts on the heads of the
  // previous clock and none is made in the clock after a prompt-class word.
  logic                      order_fresh;
  logic                      order_prompt;
  logic                      order_time;
  logic                      order_armed;
  logic                      order_gate;
  logic                      prompt_before_time;
  logic                      prompt_before_gate;
  logic                      time_before_gate;
  logic                      time_reached;
  logic                      gate_reached;
  logic                      order_taken;
  logic [ORDER_SETTLE_W-1:0] order_settle;

  assign order_taken = prompt_taken || time_taken || gate_taken;

  always_ff @(posedge gclk) begin
    if (!rst_n || time_load) begin
      order_fresh  <= 1'b0;
      order_prompt <= 1'b0;
      order_time   <= 1'b0;
      order_armed  <= 1'b0;
      order_gate   <= 1'b0;
    end else begin
      order_fresh  <= !order_taken;
      order_prompt <= prompt_ready;
      order_time   <= time_held;
      order_armed  <= tag_armed || time_held;
      order_gate   <= gate_held;
    end
  end

  always_ff @(posedge gclk) begin
    prompt_before_time <= coarse_lt(prompt_coarse, tag_time);
    prompt_before_gate <= coarse_lt(prompt_coarse, gate_time);
    time_before_gate   <= !coarse_lt(gate_time, tag_time);
    time_reached       <= wm_seen && !coarse_lt(wm_coarse, tag_time);
    gate_reached       <= wm_seen && !coarse_lt(wm_coarse, gate_time);
  end

  // A pair or gating tag at or beyond an armed deadline waits for its time
  // tag even before that tag falls due. Several tags can fall due in turn,
  // and the next one is held only some clocks after the previous one is
  // taken.
  assign take_prompt = order_fresh && order_prompt
                     && (!order_armed || prompt_before_time)
                     && (!order_gate || prompt_before_gate);
  assign take_time   = order_fresh && order_time && time_held
                     && (!order_prompt || !prompt_before_time)
                     && (!order_gate || time_before_gate)
                     && (time_reached || order_prompt);
  assign take_gate   = order_fresh && order_gate
                     && (!order_prompt || !prompt_before_gate)
                     && (!order_armed || !time_before_gate)
                     && (gate_reached || order_prompt);

  // ---------------------------------------------------------------------------
  // Tags the stream has reached
  // ---------------------------------------------------------------------------
  // A held tag, or an armed deadline, at or below the prompt watermark will be
  // written, so it counts as work. The compares run on the free clock against
  // the live watermark, because the gate stays shut while the watermark moves
  // under an armed deadline.
  logic time_pending;
  logic gate_pending;

  assign time_pending = tag_enable && (tag_armed || time_held) && !coarse_lt(wm, tag_time);
  assign gate_pending = gate_held && !coarse_lt(wm, gate_time);

  always_ff @(posedge clk) begin
    if (!rst_n || time_load) begin
      pending <= 1'b0;
    end else begin
      pending <= wm_valid && (time_pending || gate_pending);
    end
  end

  // ---------------------------------------------------------------------------
  // Gate enable
  // ---------------------------------------------------------------------------
  // A held tag waits for the prompt watermark, which at idle moves once per
  // sorter watermark. The gate opens when its coarse part moves and for
  // ORDER_SETTLE clocks after any change to the order inputs, so the
  // registered compares and flags settle before it closes again.
  always_ff @(posedge gclk) begin
    if (!rst_n || time_load) begin
      order_settle <= '0;
    end else if (wm_moved || tag_due || gate_event || order_taken) begin
      order_settle <= ORDER_SETTLE_W'(ORDER_SETTLE);
    end else if (order_settle != '0) begin
      order_settle <= order_settle - 1'b1;
    end
  end

  assign active = ((time_held || gate_held) && (wm_moved || (order_settle != '0)))
                || gate_event || tag_due || tag_arm
                || ((tag_armed || time_held) && !tag_enable)
                || (tag_armed && (tag_interval == '0))
                || (wm_valid && !wm_seen);

endmodule
