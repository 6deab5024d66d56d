// =============================================================================
// brg_coinc.sv : prompt and delayed coincidence windows
// =============================================================================

module brg_coinc
  import brg_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                cg_open,
    input  logic                                test_cg_en,
    // The unit reads a few fields of the shared configuration and commands.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                cfg,
    input  cmd_t                                cmd,
    /* verilator lint_on UNUSEDSIGNAL */
           brg_merge_if.dst                     merged,
           brg_coinc_if.src                     pairs,
    output cnt_inc_t        [COINC_NUM_CNT-1:0] inc_prompt,
    output cnt_inc_t        [COINC_NUM_CNT-1:0] inc_delayed,
    output cnt_inc_t                            inc_delay_drop,
    output cnt_inc_t                            inc_delay_flush,
    output logic                                idle,
    output logic                                held_idle
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic gclk;
  logic activity;
  logic prompt_busy;
  logic prompt_open;
  logic delay_busy;
  logic delay_wake;
  logic delayed_busy;
  logic delayed_open;
  logic delayed_clear;
  logic flush_busy;
  logic prompt_settle;

  assign activity = merged.valid || prompt_busy || prompt_settle || delay_wake || delayed_busy
                  || delayed_clear || flush_busy || cmd.time_load;

  brg_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (activity || cg_open),
      .test_enable(test_cg_en),
      .gclk       (gclk)
  );

  // ---------------------------------------------------------------------------
  // Prompt comparator
  // ---------------------------------------------------------------------------
  /* verilator lint_off PINCONNECTEMPTY */
  brg_coinc_window u_prompt (
      .clk       (gclk),
      .rst_n     (rst_n),
      .cg_open   (cg_open),
      .test_cg_en(test_cg_en),
      .clear     (cmd.time_load),
      .window    (cfg.window),
      .fan       (cfg.fan),
      .sector_id (cfg.sector_id),
      .beat_valid(merged.valid),
      .beat      (merged.data),
      .pair_valid(pairs.prompt_valid),
      .pair      (pairs.prompt),
      .wm_valid  (pairs.wm_valid),
      .wm        (pairs.wm),
      .inc       (inc_prompt),
      .group_open(prompt_open),
      .held      (),
      .busy      (prompt_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Delayed stream and comparator
  // ---------------------------------------------------------------------------
  logic                      delayed_run;
  logic                      delayed_valid;
  mbeat_t                    delayed_beat;
  logic   [DELAY_HELD_W-1:0] delay_held;
  logic   [DELAY_HELD_W-1:0] window_held;

  // Turning the delayed path off empties it in one clock, and every single it
  // held goes to the flush count.
  assign delayed_clear = cmd.time_load
                      || (!delayed_run && (delay_busy || delayed_open || window_held != '0));

  brg_coinc_delay u_delay (
      .clk         (gclk),
      .rst_n       (rst_n),
      .cg_open     (cg_open),
      .test_cg_en  (test_cg_en),
      .clear       (cmd.time_load),
      .enable      (delayed_run),
      .delay_offset(cfg.delay_offset),
      .beat_valid  (merged.valid),
      .beat        (merged.data),
      .out_valid   (delayed_valid),
      .out_beat    (delayed_beat),
      .inc_drop    (inc_delay_drop),
      .held        (delay_held),
      .busy        (delay_busy),
      .wake        (delay_wake)
  );

  // The delayed watermark has no consumer, because delayed words are not
  // ordered against tags.
  /* verilator lint_off PINCONNECTEMPTY */
  brg_coinc_window u_delayed (
      .clk       (gclk),
      .rst_n     (rst_n),
      .cg_open   (cg_open),
      .test_cg_en(test_cg_en),
      .clear     (delayed_clear),
      .window    (cfg.window),
      .fan       (cfg.fan),
      .sector_id (cfg.sector_id),
      .beat_valid(delayed_valid),
      .beat      (delayed_beat),
      .pair_valid(pairs.delayed_valid),
      .pair      (pairs.delayed),
      .wm_valid  (),
      .wm        (),
      .inc       (inc_delayed),
      .group_open(delayed_open),
      .held      (window_held),
      .busy      (delayed_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Flush count
  // ---------------------------------------------------------------------------
  // A flush can discard more singles than one counter increment carries, so
  // the rest is handed on over the next clocks. The path stays off until the
  // count is done, so the remainder never exceeds DELAY_HELD_MAX.
  localparam int FLUSH_STEP = (1 << CNT_INC_W) - 1;

  logic [DELAY_HELD_W-1:0] flush_left;
  logic [DELAY_HELD_W-1:0] flush_step;
  logic [DELAY_HELD_W-1:0] flush_new;

  assign delayed_run = cfg.delayed_enable && (flush_left == '0);
  assign flush_step  = (flush_left > DELAY_HELD_W'(FLUSH_STEP)) ? DELAY_HELD_W'(FLUSH_STEP) : flush_left;
  assign flush_new = delayed_clear ? delay_held + window_held : '0;

  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      flush_left      <= '0;
      inc_delay_flush <= '0;
    end else begin
      flush_left      <= flush_left - flush_step + flush_new;
      inc_delay_flush <= cnt_inc_t'(flush_step);
    end
  end

  assign flush_busy = (flush_left != '0) || (inc_delay_flush != '0);

  // brg_lm compares the prompt watermark a clock after it is written, so the
  // unit stays busy for that clock. The flag holds the gate open until it
  // falls. On the free clock it would be the only register there, and the
  // clock tree would balance it with a chain of buffers that toggles in
  // every clock.
  always_ff @(posedge gclk) begin
    if (!rst_n) begin
      prompt_settle <= 1'b0;
    end else begin
      prompt_settle <= prompt_busy;
    end
  end

  assign held_idle = !prompt_busy && !prompt_settle && !prompt_open && !delay_busy
                   && !delayed_busy && !delayed_open && !flush_busy;
  assign idle      = !merged.valid && held_idle;

endmodule
