// =============================================================================
// brg_lm_pack_formal.sv : proof harness of the packer's accumulator
// =============================================================================

module brg_lm_pack_formal #(
    parameter  int PAYLOAD_W  = 5,
    parameter  int RECORD_MAX = 7,
    localparam int ACC_W      = PAYLOAD_W + RECORD_MAX - 1,
    localparam int FILL_W     = $clog2(ACC_W + 1),
    localparam int LENGTH_W   = $clog2(RECORD_MAX + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic [RECORD_MAX-1:0] in_bits,
    input logic [  LENGTH_W-1:0] in_length,
    input logic                  flush,
    input logic                  out_ready,
    input logic                  pick,
    input logic [  LENGTH_W-1:0] pick_offset,
    input logic                  pad_pick,
    input logic [    FILL_W-1:0] pad_offset
);

  localparam logic [FILL_W-1:0] ONE_WORD = FILL_W'(PAYLOAD_W);
  localparam logic [FILL_W-1:0] TWO_WORDS = FILL_W'(2 * PAYLOAD_W);

  logic                 in_ready;
  logic                 out_valid;
  logic [PAYLOAD_W-1:0] out_payload;
  logic                 out_start;
  logic                 padded;
  logic                 opened;
  logic                 partial;
  logic                 empty;

  brg_lm_pack_acc #(
      .PAYLOAD_W (PAYLOAD_W),
      .RECORD_MAX(RECORD_MAX)
  ) u_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_bits    (in_bits),
      .in_length  (in_length),
      .flush      (flush),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_payload(out_payload),
      .out_start  (out_start),
      .padded     (padded),
      .opened     (opened),
      .partial    (partial),
      .empty      (empty)
  );

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (in_length != '0);
    assume (in_length <= LENGTH_W'(RECORD_MAX));
  end

  // ---------------------------------------------------------------------------
  // Reference fill
  // ---------------------------------------------------------------------------
  // Words leave from the head and records join at the tail, a word before a
  // record in the same clock. A pad rounds the fill up to one word.
  logic              take;
  logic              pop;
  logic [FILL_W-1:0] held;
  logic [FILL_W-1:0] tail;

  assign take = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign tail = pop ? held - ONE_WORD : held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (padded) begin
      held <= ONE_WORD;
    end else begin
      held <= tail + (take ? FILL_W'(in_length) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked record bit
  // ---------------------------------------------------------------------------
  // One bit of one taken record, both chosen freely, is placed in the
  // reference stream by the reference fill and checked in the word that
  // carries it out.
  logic              tracking;
  logic [       1:0] tracked_word;
  logic [FILL_W-1:0] tracked_place;
  logic              tracked_value;
  logic              tracked_first;
  logic [FILL_W-1:0] pick_place;
  logic              tracked_out;
  logic [  FILL_W:0] tracked_position;

  assign pick_place       = tail + FILL_W'(pick_offset);
  assign tracked_out      = tracking && pop && (tracked_word == '0);
  assign tracked_position = {1'b0, tracked_place} + ((tracked_word == 2'd2) ? {1'b0, TWO_WORDS}
                          : (tracked_word == 2'd1) ? {1'b0, ONE_WORD} : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (!tracking && take && pick && (pick_offset < in_length)) begin
      tracking      <= 1'b1;
      tracked_value <= in_bits[RECORD_MAX-1-pick_offset];
      tracked_first <= (pick_offset == '0);
      if (pick_place >= TWO_WORDS) begin
        tracked_word  <= 2'd2;
        tracked_place <= pick_place - TWO_WORDS;
      end else if (pick_place >= ONE_WORD) begin
        tracked_word  <= 2'd1;
        tracked_place <= pick_place - ONE_WORD;
      end else begin
        tracked_word  <= 2'd0;
        tracked_place <= pick_place;
      end
    end else if (tracking && pop) begin
      if (tracked_word == '0) begin
        tracking <= 1'b0;
      end else begin
        tracked_word <= tracked_word - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked padding bit
  // ---------------------------------------------------------------------------
  logic              pad_tracking;
  logic [FILL_W-1:0] pad_place;
  logic              pad_out;

  assign pad_out = pad_tracking && pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pad_tracking <= 1'b0;
    end else if (!pad_tracking && padded && pad_pick && (pad_offset >= held)
                 && (pad_offset < ONE_WORD)) begin
      pad_tracking <= 1'b1;
      pad_place    <= pad_offset;
    end else if (pad_out) begin
      pad_tracking <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  p_word_whole: assert property (@(posedge clk) !rst_n || !out_valid || held >= ONE_WORD);

  p_word_shown: assert property (@(posedge clk) !rst_n || held < ONE_WORD || out_valid);

  p_pad_flush: assert property (@(posedge clk) !rst_n || !padded || flush);

  p_pad_partial: assert property (@(posedge clk)
    !rst_n || !padded || (held != '0 && held < ONE_WORD));

  p_tracked_bit: assert property (@(posedge clk)
    !rst_n || !tracked_out || out_payload[PAYLOAD_W-1-tracked_place] == tracked_value);

  p_tracked_start: assert property (@(posedge clk)
    !rst_n || !tracked_out || tracked_place != '0 || out_start == tracked_first);

  p_pad_zero: assert property (@(posedge clk)
    !rst_n || !pad_out || !out_payload[PAYLOAD_W-1-pad_place]);

  p_take_one: assert property (@(posedge clk)
    !rst_n || flush || !in_valid || held >= ONE_WORD || in_ready);

  p_take_two: assert property (@(posedge clk)
    !rst_n || flush || !in_valid || !out_ready || held >= TWO_WORDS || in_ready);

  p_partial: assert property (@(posedge clk)
    !rst_n || partial == (held != '0 && held != ONE_WORD && held != TWO_WORDS));

  p_empty: assert property (@(posedge clk) !rst_n || empty == (held == '0));

  // inductive strengthening on the unit's storage
  p_fill: assert property (@(posedge clk) !rst_n || u_acc.fill == held);

  p_fill_range: assert property (@(posedge clk) !rst_n || held <= FILL_W'(ACC_W));

  p_tail_zero: assert property (@(posedge clk)
    !rst_n || held == '0 || (u_acc.bits & ({ACC_W{1'b1}} >> held)) == '0);

  p_tracked_range: assert property (@(posedge clk)
    !rst_n || !tracking || (tracked_word <= 2'd2 && tracked_place < ONE_WORD));

  p_tracked_held: assert property (@(posedge clk)
    !rst_n || !tracking || (tracked_position < {1'b0, held}
                            && u_acc.bits[ACC_W-1-tracked_position] == tracked_value));

  p_tracked_head: assert property (@(posedge clk)
    !rst_n || !tracking || tracked_place != '0 || tracked_word != '0
    || u_acc.start == tracked_first);

  p_tracked_later: assert property (@(posedge clk)
    !rst_n || !tracking || tracked_place != '0 || tracked_word == '0 || !tracked_first);

  p_pad_held: assert property (@(posedge clk)
    !rst_n || !pad_tracking || (held >= ONE_WORD && pad_place < ONE_WORD
                                && !u_acc.bits[ACC_W-1-pad_place]));

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  c_two_words: cover property (@(posedge clk) rst_n && held >= TWO_WORDS && in_valid && !in_ready);

  c_tracked_start: cover property (@(posedge clk) rst_n && tracked_out && tracking
                                    && tracked_first && tracked_place == '0 && out_start);

  c_pad_out: cover property (@(posedge clk) rst_n && pad_out && pad_place == ONE_WORD - 1'b1);

  c_take_pop: cover property (@(posedge clk) rst_n && take && pop && held > ONE_WORD);

endmodule
