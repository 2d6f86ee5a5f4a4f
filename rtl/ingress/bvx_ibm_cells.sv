// Ingress cell buffer

module bvx_ibm_cells
  import bvx_pkg::*;
  import bvx_ibm_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         cell_write,
  input  logic [          ISLOT_W-1:0] cell_slot,
  input  logic [           SLOT_W-1:0] cell_data,
  input  logic                         tail_write,
  input  logic [          ISLOT_W-1:0] tail_slot,
  input  logic [TAIL_MACROS*MACRO_W-1:0] tail_data,
  input  logic                         read,
  input  logic [          ISLOT_W-1:0] read_slot,
  output logic [           SLOT_W-1:0] read_data
);

  logic [ SUBBANKS-1:0][SLOT_W-1:0] row_data;
  logic                             read_pin;
  logic [SUBBANK_W-1:0]             read_pin_subbank;
  logic [SUBBANK_W-1:0]             read_subbank;

  // One row of macros per sub-bank, written whole
  for (genvar bank = 0; bank < SUBBANKS; bank++) begin : g_subbank
    logic             cell_here;
    logic             tail_here;
    logic [ROW_W-1:0] write_row;

    assign cell_here = cell_write && (subbank_of(cell_slot) == SUBBANK_W'(bank));
    assign tail_here = tail_write && (subbank_of(tail_slot) == SUBBANK_W'(bank));
    assign write_row = tail_here ? row_of(tail_slot) : row_of(cell_slot);

    for (genvar column = 0; column < MACROS; column++) begin : g_column
      logic               write;
      logic [MACRO_W-1:0] write_data;

      // A short tail cell fills only the first columns of its row
      if (column < TAIL_MACROS) begin : g_tail_column
        assign write      = cell_here || tail_here;
        assign write_data = tail_here ? tail_data[column*MACRO_W+:MACRO_W] :
                                        cell_data[column*MACRO_W+:MACRO_W];
      end else begin : g_cell_column
        assign write      = cell_here;
        assign write_data = cell_data[column*MACRO_W+:MACRO_W];
      end

      bvx_ram_1p #(
          .DEPTH(SUBBANK_ROWS),
          .WIDTH(MACRO_W),
          .PIN_FLOPS(1'b1)
      ) u_macro (
          .clk(clk),
          .rst_n(rst_n),
          .write(write),
          .write_address(write_row),
          .write_data(write_data),
          .read(read && (subbank_of(read_slot) == SUBBANK_W'(bank))),
          .read_address(row_of(read_slot)),
          .read_data(row_data[bank][column*MACRO_W+:MACRO_W])
      );
    end
  end

  // Select the row whose macros were read last cycle, a cycle after their pin flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pin         <= 1'b0;
      read_pin_subbank <= '0;
      read_subbank     <= '0;
    end else begin
      read_pin <= read;
      if (read) read_pin_subbank <= subbank_of(read_slot);
      if (read_pin) read_subbank <= read_pin_subbank;
    end
  end

  assign read_data = row_data[read_subbank];

endmodule
