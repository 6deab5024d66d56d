// =============================================================================
// brg_lm_pack_checker.sv : handshake, fill and stream checks of the packer
// =============================================================================

module brg_lm_pack_checker
  import brg_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input coarse_t         now,
    input logic            in_valid,
    input logic            in_ready,
    input pack_in_t        in_entry,
    input logic            drain,
    input logic            out_valid,
    input logic            out_ready,
    input logic [LM_W-1:0] out_word,
    input logic            out_packed,
    input logic            record_packed,
    input logic            active,
    input logic            empty,
    input logic            fixed_load,
    input logic            stages_empty,
    input logic            acc_in_valid,
    input logic            acc_in_ready,
    input logic [     6:0] acc_fill,
    input logic            acc_flush,
    input logic            acc_padded,
    input logic            acc_partial,
    input logic            acc_opened,
    input logic            timer_flush,
    input logic [PACK_FLUSH_W-1:0] flush_periods,
    input coarse_t         deadline
);

  localparam int ACC_W = PACK_PAYLOAD_W + PACK_RECORD_MAX - 1;
  localparam int ONE_WORD = PACK_PAYLOAD_W;
  localparam int TWO_WORDS = 2 * PACK_PAYLOAD_W;

  default clocking cb @(posedge clk);
  endclocking

  // The disable condition also takes rst_n as the last edge sampled it,
  // because rst_n released at an edge is already high when the samples of
  // that edge, taken in the reset clock, are checked.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  default disable iff (!rst_n || !rst_n_q);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_word)
                                               && $stable(out_packed))
  else $error("packer output changed before it was written");

  a_out_known :
  assert property (out_valid |-> !$isunknown({out_word, out_packed}))
  else $error("packer output unknown");

  a_take_ready :
  assert property (fixed_load |-> in_valid && in_ready)
  else $error("packer took an entry without in_ready");

  a_record_pulse :
  assert property (record_packed |-> !acc_flush)
  else $error("record packed during a flush");

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  a_fill_range :
  assert property (acc_fill <= 7'(ACC_W))
  else $error("accumulator fill %0d beyond %0d bits", acc_fill, ACC_W);

  a_word_whole :
  assert property (out_valid && out_packed |-> acc_fill >= 7'(ONE_WORD))
  else $error("packed word written before it was full");

  a_pad_flush :
  assert property (acc_padded |-> acc_flush && acc_fill != '0 && acc_fill < 7'(ONE_WORD))
  else $error("partial word padded without a flush, or an empty one");

  a_take_one :
  assert property (acc_in_valid && !acc_flush && acc_fill < 7'(ONE_WORD) |-> acc_in_ready)
  else $error("accumulator stalled with room for a record");

  a_take_two :
  assert property (acc_in_valid && !acc_flush && out_ready && acc_fill < 7'(TWO_WORDS)
                   |-> acc_in_ready)
  else $error("accumulator stalled while a word was written");

  a_timer_early :
  assert property (acc_padded && timer_flush |-> !coarse_lt(now, deadline))
  else $error("partial word flushed before its deadline");

  // The timer pads a partial word in the clock after its deadline, or as soon
  // as the full word ahead of it has been written.
  coarse_t                 partial_since;
  logic [PACK_FLUSH_W-1:0] partial_limit;
  coarse_t                 partial_age;

  always_ff @(posedge clk) begin
    if (acc_opened) begin
      partial_since <= now;
      partial_limit <= flush_periods;
    end
  end

  assign partial_age = now - partial_since;

  a_timer_late :
  assert property (acc_partial && acc_fill < 7'(ONE_WORD)
                   && partial_age >= COARSE_W'(partial_limit) + 2 |-> acc_padded)
  else $error("partial word held %0d periods, flush after %0d", partial_age, partial_limit);

  // ---------------------------------------------------------------------------
  // Gate enable and status
  // ---------------------------------------------------------------------------
  a_active :
  assert property (!active |-> stages_empty && !out_valid && (acc_fill < 7'(ONE_WORD))
                               && (!drain || acc_fill == '0))
  else $error("packer gate closed with work to do");

  a_partial_only :
  assert property (!active && !empty |-> acc_partial)
  else $error("packer not empty without a partial word");

  // ---------------------------------------------------------------------------
  // Reference coding
  // ---------------------------------------------------------------------------
  typedef struct {
    logic                       layer;
    logic [SECTOR_W-1:0]        sector;
    int                         tof_shift;
    int                         tof_short;
    logic                       e_drop;
    int                         e_short;
    int                         e_base;
  } settings_t;

  typedef struct {
    logic                       is_word;
    logic [LM_W-1:0]            word;
    logic [PACK_RECORD_MAX-1:0] bits;
    int                         length;
  } item_t;

  function automatic item_t append(input item_t item, input logic [31:0] value, input int width);
    for (int i = width - 1; i >= 0; i--) begin
      item.bits[PACK_RECORD_MAX-1-item.length] = value[i];
      item.length++;
    end
    return item;
  endfunction

  function automatic item_t energy_field(input item_t item, input int value, input int width,
                                         input settings_t s);
    int diff;
    diff = value - s.e_base;
    if (diff >= 0 && diff < (1 << s.e_short)) begin
      item = append(item, 0, 1);
      item = append(item, diff, s.e_short);
    end else begin
      item = append(item, 1, 1);
      item = append(item, value, width);
    end
    return item;
  endfunction

  function automatic item_t code_entry(input pack_in_t entry, input settings_t s);
    item_t                item;
    logic [CRYSTAL_W-1:0] crystal_a;
    logic [CRYSTAL_W-1:0] crystal_b;
    int                   tof;
    int                   value_a;
    int                   value_b;
    int                   width;
    item.is_word = (entry.kind != PACK_RECORD);
    item.word    = entry.word;
    item.bits    = '0;
    item.length  = 0;
    if (!item.is_word) begin
      crystal_a = entry.word[61:47];
      crystal_b = entry.word[46:32];
      tof       = $signed(entry.word[31:16]);
      tof       = tof >>> s.tof_shift;
      width     = s.layer ? 7 : 8;
      value_a   = s.layer ? int'(entry.word[15:9]) : int'(entry.word[15:8]);
      value_b   = s.layer ? int'(entry.word[7:1]) : int'(entry.word[7:0]);
      item      = append(item, {31'd0, 1'b1}, 1);
      item      = append(item, {31'd0, entry.delayed}, 1);
      if (crystal_a[14:11] == s.sector) begin
        item = append(item, crystal_a, 11);
        item = append(item, crystal_b, 15);
      end else begin
        item = append(item, crystal_b, 11);
        item = append(item, crystal_a, 15);
      end
      if (s.layer) begin
        item = append(item, {30'd0, entry.layer_a, entry.layer_b}, 2);
      end
      if (tof >= -(1 << (s.tof_short - 1)) && tof < (1 << (s.tof_short - 1))) begin
        item = append(item, 0, 1);
        item = append(item, tof, s.tof_short);
      end else begin
        item = append(item, 1, 1);
        item = append(item, tof, 16);
      end
      if (!s.e_drop) begin
        item = energy_field(item, value_a, width, s);
        item = energy_field(item, value_b, width, s);
      end
    end
    return item;
  endfunction

  function automatic settings_t settings_of(input logic [LM_W-1:0] word);
    settings_t s;
    s.layer     = word[TAG_FORMAT_BIT];
    s.sector    = word[FMT_SECTOR_LSB+:SECTOR_W];
    s.tof_shift = int'(word[FMT_TOF_SHIFT_LSB+:PACK_TOF_SHIFT_W]);
    s.tof_short = int'(word[FMT_TOF_SHORT_LSB+:PACK_TOF_SHORT_W]);
    s.e_drop    = word[FMT_E_DROP_BIT];
    s.e_short   = int'(word[FMT_E_SHORT_LSB+:PACK_E_SHORT_W]);
    s.e_base    = int'(word[FMT_E_BASE_LSB+:PACK_E_BASE_W]);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference stream
  // ---------------------------------------------------------------------------
  // Every entry taken is coded in input order. Each packed word must continue
  // the record in progress bit for bit, and may end in padding only where a
  // record ends. A tag or format word must find no record in progress and be
  // the next entry.
  settings_t settings;
  item_t     expected[$];
  int        offset;
  logic      bits_fault;
  logic      start_fault;
  logic      pad_fault;
  logic      word_fault;
  logic      lost_fault;
  int        records_taken;
  int        records_packed;

  always_ff @(posedge clk) begin
    item_t head;
    logic  padding;
    logic  bit_value;
    if (!rst_n) begin
      settings       <= '{1'b0, '0, 0, 12, 1'b0, 7, 0};
      expected.delete();
      offset         <= 0;
      bits_fault     <= 1'b0;
      start_fault    <= 1'b0;
      pad_fault      <= 1'b0;
      word_fault     <= 1'b0;
      lost_fault     <= 1'b0;
      records_taken  <= 0;
      records_packed <= 0;
    end else begin
      bits_fault  <= 1'b0;
      start_fault <= 1'b0;
      pad_fault   <= 1'b0;
      word_fault  <= 1'b0;
      lost_fault  <= 1'b0;

      // written words
      if (out_valid && out_ready && out_packed) begin
        int position;
        position = offset;
        padding  = 1'b0;
        if (out_word[PACK_START_BIT] != (offset == 0)) begin
          start_fault <= 1'b1;
        end
        for (int i = PACK_PAYLOAD_W - 1; i >= 0; i--) begin
          bit_value = out_word[i];
          if (padding) begin
            if (bit_value) begin
              pad_fault <= 1'b1;
            end
          end else if (position == 0 && !bit_value) begin
            padding = 1'b1;
            if (i == PACK_PAYLOAD_W - 1) begin
              pad_fault <= 1'b1;
            end
          end else if (expected.size() == 0 || expected[0].is_word) begin
            bits_fault <= 1'b1;
            padding = 1'b1;
          end else begin
            head = expected[0];
            if (bit_value != head.bits[PACK_RECORD_MAX-1-position]) begin
              bits_fault <= 1'b1;
            end
            position++;
            if (position == head.length) begin
              void'(expected.pop_front());
              position = 0;
            end
          end
        end
        offset <= position;
      end else if (out_valid && out_ready) begin
        if (offset != 0 || expected.size() == 0 || !expected[0].is_word
            || expected[0].word != out_word) begin
          word_fault <= 1'b1;
        end
        if (expected.size() != 0) begin
          void'(expected.pop_front());
        end
      end

      // taken entries
      if (in_valid && in_ready) begin
        expected.push_back(code_entry(in_entry, settings));
        if (in_entry.kind == PACK_RECORD) begin
          records_taken <= records_taken + 1;
        end
        if (in_entry.kind == PACK_RISE) begin
          settings <= settings_of(in_entry.word);
        end
      end
      if (record_packed) begin
        records_packed <= records_packed + 1;
      end

      // nothing left behind
      if (empty && (expected.size() != 0 || offset != 0) && !(out_valid && out_ready)
          && !(in_valid && in_ready)) begin
        lost_fault <= 1'b1;
      end
    end
  end

  a_stream_bits :
  assert property (!bits_fault)
  else $error("packed word bits differ from the records taken");

  a_stream_start :
  assert property (!start_fault)
  else $error("start flag differs from the record boundary");

  a_stream_padding :
  assert property (!pad_fault)
  else $error("padding not zero, inside a record or filling a whole word");

  a_word_order :
  assert property (!word_fault)
  else $error("tag or format word out of order, or with a record in progress");

  a_nothing_lost :
  assert property (!lost_fault)
  else $error("packer empty with entries not written");

  a_records_counted :
  assert property (empty |-> records_packed == records_taken)
  else $error("records packed %0d, records taken %0d", records_packed, records_taken);

endmodule

bind brg_lm_pack brg_lm_pack_checker u_pack_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .now          (now),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_entry     (in_entry),
    .drain        (drain),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_word     (out_word),
    .out_packed   (out_packed),
    .record_packed(record_packed),
    .active       (active),
    .empty        (empty),
    .fixed_load   (fixed_load),
    .stages_empty (stages_empty),
    .acc_in_valid (u_acc.in_valid),
    .acc_in_ready (acc_in_ready),
    .acc_fill     (u_acc.fill),
    .acc_flush    (acc_flush),
    .acc_padded   (acc_padded),
    .acc_partial  (acc_partial),
    .acc_opened   (acc_opened),
    .timer_flush  (timer_flush),
    .flush_periods(flush_periods),
    .deadline     (deadline)
);
