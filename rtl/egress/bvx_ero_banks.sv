// Two one-port banks with registered pins

module bvx_ero_banks #(
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write,
    input  logic              write_bank,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read,
    input  logic              read_bank,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  logic             pending_read;
  logic             pending_bank;
  logic             data_bank;
  logic [WIDTH-1:0] bank_data    [2];

  // Let each bank register its macro pins, with a copy of every pin flop per group of macros,
  // because one address drives every macro of the bank. A write takes the port from a read of
  // the same bank, as the macro would.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic write_request;
    logic read_request;

    assign write_request = write && write_bank == 1'(bank);
    assign read_request  = read && read_bank == 1'(bank);

    bvx_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .PIN_FLOPS(1'b1)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .write(write_request),
        .write_address(write_address),
        .write_data(write_data),
        .read(read_request && !write_request),
        .read_address(read_address),
        .read_data(bank_data[bank])
    );
  end

  // Select the bank read two cycles earlier
  always_ff @(posedge clk) begin
    if (!rst_n) pending_read <= 1'b0;
    else pending_read <= read;
  end

  always_ff @(posedge clk) begin
    if (read) pending_bank <= read_bank;
    if (pending_read) data_bank <= pending_bank;
  end

  assign read_data = bank_data[data_bank];

endmodule
