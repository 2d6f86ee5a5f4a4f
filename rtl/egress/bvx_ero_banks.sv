// Two one-port banks with registered inputs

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

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic              write_request;
    logic              read_request;
    logic              access_valid;
    logic              access_kind;
    logic              access_write;
    logic              access_read;
    logic [ADDR_W-1:0] access_address;
    logic [ WIDTH-1:0] access_data;

    assign write_request = write && write_bank == 1'(bank);
    assign read_request  = read && read_bank == 1'(bank);

    // Register the macro inputs, because one address drives every macro of the bank. Reads and
    // writes take the same extra cycle, so their order on the bank is kept.
    always_ff @(posedge clk) begin
      if (!rst_n) access_valid <= 1'b0;
      else access_valid <= write_request || read_request;
    end

    // Derive both controls from one kind bit, so they never meet even before the first reset
    assign access_write = access_valid && access_kind;
    assign access_read  = access_valid && !access_kind;

    always_ff @(posedge clk) begin
      access_kind <= write_request;
      if (write_request) access_address <= write_address;
      else if (read_request) access_address <= read_address;
      if (write_request) access_data <= write_data;
    end

    bvx_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .write(access_write),
        .write_address(access_address),
        .write_data(access_data),
        .read(access_read),
        .read_address(access_address),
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
