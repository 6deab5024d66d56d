// =============================================================================
// brg_pe_store.sv : even and odd sample banks, blocks side by side
// =============================================================================

module brg_pe_store
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,
    input logic core_clk,

    // ingest writes, every block at one index
    input logic                                     store_we,
    input logic [STORE_IDX_W-1:0]                   store_index,
    input logic [ NUM_BLOCKS-1:0][STORE_WORD_W-1:0] store_word,

    // engine reads of one block
    input  logic [     BLOCK_W-1:0] read_block,
    input  logic                    even_read,
    input  logic [ BANK_ADDR_W-1:0] even_addr,
    input  logic                    odd_read,
    input  logic [ BANK_ADDR_W-1:0] odd_addr,
    output logic [STORE_WORD_W-1:0] even_data,
    output logic [STORE_WORD_W-1:0] odd_data
);

  localparam int NUM_BANKS = 2;
  localparam int BANK_EVEN = 0;
  localparam int BANK_ODD = 1;
  localparam int BANK_W = NUM_BLOCKS * STORE_WORD_W;

  logic [  NUM_BANKS-1:0]                   bank_write;
  logic [  NUM_BANKS-1:0]                   bank_read;
  logic [  NUM_BANKS-1:0][ BANK_ADDR_W-1:0] bank_addr;
  logic [  NUM_BANKS-1:0][      BANK_W-1:0] bank_rdata;
  logic [ NUM_BLOCKS-1:0]                   block_fields;
  logic [ NUM_BLOCKS-1:0][STORE_WORD_W-1:0] even_words;
  logic [ NUM_BLOCKS-1:0][STORE_WORD_W-1:0] odd_words;
  logic [    BLOCK_W-1:0]                   even_block_q;
  logic [    BLOCK_W-1:0]                   odd_block_q;
  logic [BANK_ADDR_W-1:0]                   write_addr;
  logic                                     write_odd;

  assign write_addr   = store_index[BANK_ADDR_W:1];
  assign write_odd    = store_index[0];
  assign block_fields = NUM_BLOCKS'(1) << read_block;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // One write stores the eight block words of a sample index. A read fetches
  // only the field of the block being served, so the wrapper clocks only the
  // macro that holds it. The address follows the read request, so between
  // triggers it holds the last write address instead of returning to the
  // address generator's after every write.
  assign bank_write[BANK_EVEN] = store_we && !write_odd;
  assign bank_write[BANK_ODD]  = store_we && write_odd;
  assign bank_read[BANK_EVEN]  = even_read;
  assign bank_read[BANK_ODD]   = odd_read;
  assign bank_addr[BANK_EVEN]  = bank_read[BANK_EVEN] ? even_addr : write_addr;
  assign bank_addr[BANK_ODD]   = bank_read[BANK_ODD] ? odd_addr : write_addr;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    brg_ram_sp #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  (BANK_W),
        .FIELD_W(STORE_WORD_W)
    ) u_bank (
        .clk        (clk),
        .en         (bank_write[bank] || bank_read[bank]),
        .we         (bank_write[bank]),
        .addr       (bank_addr[bank]),
        .read_fields(block_fields),
        .wdata      (store_word),
        .rdata      (bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data of the block last read
  // ---------------------------------------------------------------------------
  // Reads come only from the address generator, so the core clock is running
  // whenever these load.
  always_ff @(posedge core_clk) begin
    if (even_read) begin
      even_block_q <= read_block;
    end
    if (odd_read) begin
      odd_block_q <= read_block;
    end
  end

  assign even_words = bank_rdata[BANK_EVEN];
  assign odd_words  = bank_rdata[BANK_ODD];
  assign even_data  = even_words[even_block_q];
  assign odd_data   = odd_words[odd_block_q];

endmodule
