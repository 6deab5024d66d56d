// =============================================================================
// brg_pe_store.sv : even and odd sample banks per block
// =============================================================================

module brg_pe_store
  import brg_pkg::*;
  import brg_pe_pkg::*;
(
    input logic clk,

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

  logic [ NUM_BLOCKS-1:0][NUM_BANKS-1:0]                   bank_write;
  logic [ NUM_BLOCKS-1:0][NUM_BANKS-1:0]                   bank_read;
  logic [ NUM_BLOCKS-1:0][NUM_BANKS-1:0][ BANK_ADDR_W-1:0] bank_addr;
  logic [ NUM_BLOCKS-1:0][NUM_BANKS-1:0][STORE_WORD_W-1:0] bank_rdata;
  logic [    BLOCK_W-1:0]                                  even_block_q;
  logic [    BLOCK_W-1:0]                                  odd_block_q;
  logic [BANK_ADDR_W-1:0]                                  write_addr;
  logic                                                    write_odd;

  assign write_addr = store_index[BANK_ADDR_W:1];
  assign write_odd  = store_index[0];

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    assign bank_write[block][BANK_EVEN] = store_we && !write_odd;
    assign bank_write[block][BANK_ODD]  = store_we && write_odd;
    assign bank_read[block][BANK_EVEN]  = even_read && (read_block == BLOCK_W'(block));
    assign bank_read[block][BANK_ODD]   = odd_read && (read_block == BLOCK_W'(block));
    assign bank_addr[block][BANK_EVEN]  = bank_write[block][BANK_EVEN] ? write_addr : even_addr;
    assign bank_addr[block][BANK_ODD]   = bank_write[block][BANK_ODD] ? write_addr : odd_addr;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      brg_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(STORE_WORD_W)
      ) u_bank (
          .clk  (clk),
          .en   (bank_write[block][bank] || bank_read[block][bank]),
          .we   (bank_write[block][bank]),
          .addr (bank_addr[block][bank]),
          .wdata(store_word[block]),
          .rdata(bank_rdata[block][bank])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data of the block last read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (even_read) begin
      even_block_q <= read_block;
    end
    if (odd_read) begin
      odd_block_q <= read_block;
    end
  end

  assign even_data = bank_rdata[even_block_q][BANK_EVEN];
  assign odd_data  = bank_rdata[odd_block_q][BANK_ODD];

endmodule
