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
    output logic                                idle
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic gclk;
  logic prompt_busy;
  logic prompt_open;
  logic delay_busy;
  logic delayed_busy;
  logic delayed_open;
  logic delayed_clear;

  brg_clock_gate u_clock_gate (
      .clk(clk),
      .enable      (merged.valid || prompt_busy || delay_busy || delayed_busy
                  || delayed_clear || cmd.time_load || cg_open),
      .test_enable(test_cg_en),
      .gclk(gclk)
  );

  // ---------------------------------------------------------------------------
  // Prompt comparator
  // ---------------------------------------------------------------------------
  brg_coinc_window u_prompt (
      .clk       (gclk),
      .rst_n     (rst_n),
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
      .busy      (prompt_busy)
  );

  // ---------------------------------------------------------------------------
  // Delayed stream and comparator
  // ---------------------------------------------------------------------------
  logic   delayed_valid;
  mbeat_t delayed_beat;

  // Turning the delayed path off empties it, so the unit can go idle.
  assign delayed_clear = cmd.time_load || (!cfg.delayed_enable && (delayed_open || delay_busy));

  brg_coinc_delay u_delay (
      .clk         (gclk),
      .rst_n       (rst_n),
      .clear       (cmd.time_load),
      .enable      (cfg.delayed_enable),
      .delay_offset(cfg.delay_offset),
      .beat_valid  (merged.valid),
      .beat        (merged.data),
      .out_valid   (delayed_valid),
      .out_beat    (delayed_beat),
      .inc_drop    (inc_delay_drop),
      .busy        (delay_busy)
  );

  // The delayed watermark has no consumer, because delayed words are not
  // ordered against tags.
  /* verilator lint_off PINCONNECTEMPTY */
  brg_coinc_window u_delayed (
      .clk       (gclk),
      .rst_n     (rst_n),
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
      .busy      (delayed_busy)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign idle = !merged.valid && !prompt_busy && !prompt_open && !delay_busy
              && !delayed_busy && !delayed_open;

endmodule
