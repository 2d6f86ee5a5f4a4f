// Waiting services of the buffer manager as seen by a proof

module bvx_ibm_pending_view #(
  parameter int unsigned ENTRIES = 3,
  parameter int unsigned WIDTH = 1
) (
  input logic [ENTRIES-1:0]       valid,
  input logic [ENTRIES*WIDTH-1:0] entries
);

  // Show an entry only while it is valid, because a write-back may change a free entry
  logic [ENTRIES*WIDTH-1:0] live;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      live[index*WIDTH+:WIDTH] = valid[index] ? entries[index*WIDTH+:WIDTH] : '0;
    end
  end

endmodule

bind bvx_ibm_dequeue bvx_ibm_pending_view #(
    .ENTRIES(PENDING),
    .WIDTH($bits(pending) / PENDING)
) u_pending_view (
    .valid(pending_valid),
    .entries(pending)
);
