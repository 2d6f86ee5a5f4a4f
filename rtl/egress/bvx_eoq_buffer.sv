// Egress cell buffer in row sub-banks

module bvx_eoq_buffer
  import bvx_pkg::*;
  import bvx_eoq_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Whole cell written in one cycle, a cycle after this request
  input logic               write,
  input logic [ESLOT_W-1:0] write_slot,
  input logic [ SLOT_W-1:0] write_data,

  // One host beat of up to four 64-byte chunks
  input  logic [NUM_BANKS-1:0]              read,
  input  logic [NUM_BANKS-1:0][ESLOT_W-1:0] read_slot,
  output logic [NUM_BANKS-1:0][ BANK_W-1:0] read_data,

  // Sub-banks read in the next cycle, for the allocator
  output logic [NUM_SUBBANKS-1:0] busy_next
);

  logic [NUM_BANKS-1:0]                   early_read;
  logic [NUM_BANKS-1:0][     ESLOT_W-1:0] early_slot;
  logic [NUM_BANKS-1:0]                   macro_read;
  logic [NUM_BANKS-1:0][   SUBBANK_W-1:0] macro_subbank;
  logic [NUM_BANKS-1:0][   SUBBANK_W-1:0] data_subbank;
  logic [ MACRO_W-1:0]                    macro_data   [NUM_SUBBANKS][MACROS_PER_SLOT];

  // Stage the read address, so that the allocator sees it a cycle before the macros do
  // The pin flops of the macros are the second stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      early_read <= '0;
      macro_read <= '0;
    end else begin
      early_read <= read;
      macro_read <= early_read;
    end
  end

  always_ff @(posedge clk) begin
    early_slot <= read_slot;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      macro_subbank[bank] <= subbank_of(early_slot[bank]);
      if (macro_read[bank]) data_subbank[bank] <= macro_subbank[bank];
    end
  end

  // Mark sub-banks that the macros read next cycle
  always_comb begin
    busy_next = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (early_read[bank]) busy_next[subbank_of(early_slot[bank])] = 1'b1;
    end
  end

  // Macro array
  for (genvar subbank = 0; subbank < NUM_SUBBANKS; subbank++) begin : g_subbank
    logic subbank_write;

    assign subbank_write = write && (subbank_of(write_slot) == SUBBANK_W'(subbank));

    for (genvar column = 0; column < MACROS_PER_SLOT; column++) begin : g_column
      localparam int unsigned BANK = column / MACROS_PER_BANK;

      logic column_read;

      assign column_read = early_read[BANK] && (subbank_of(early_slot[BANK]) == SUBBANK_W'(subbank));

      bvx_ram_1p #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(MACRO_W),
        .PIN_FLOPS(1'b1)
      ) u_macro (
        .clk(clk),
        .rst_n(rst_n),
        .write(subbank_write),
        .write_address(row_of(write_slot)),
        .write_data(write_data[column*MACRO_W+:MACRO_W]),
        .read(column_read),
        .read_address(row_of(early_slot[BANK])),
        .read_data(macro_data[subbank][column])
      );
    end
  end

  // Select the sub-bank that each chunk came from
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int part = 0; part < MACROS_PER_BANK; part++) begin
        read_data[bank][part*MACRO_W+:MACRO_W] = macro_data[data_subbank[bank]][bank*MACROS_PER_BANK+part];
      end
    end
  end

endmodule
