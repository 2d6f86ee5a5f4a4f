// Header check sequence over bytes 2 to 15 of a header beat

module bvx_hec_beat
  import bvx_pkg::*;
#(
  localparam int unsigned COVERED_W = LINK_W - 16
) (
  input  logic [COVERED_W-1:0] covered,
  output logic [         15:0] hec
);

  typedef logic [15:0][COVERED_W-1:0] mask_table_t;

  // Find each HEC bit's inputs by running the serial form on one header bit at a time. The
  // all-ones start makes the code affine, so the value of an all-zero header is the constant
  // term and every bit is that constant XOR a balanced tree over its mask.
  function automatic mask_table_t hec_masks();
    mask_table_t masks;
    logic [15:0] base;
    logic [15:0] column;
    masks = '0;
    base  = header_hec('0);
    for (int input_bit = 0; input_bit < COVERED_W; input_bit++) begin
      column = header_hec(LINK_W'(1) << (input_bit + 16)) ^ base;
      for (int output_bit = 0; output_bit < 16; output_bit++) begin
        masks[output_bit][input_bit] = column[output_bit];
      end
    end
    return masks;
  endfunction

  localparam mask_table_t MASKS = hec_masks();
  localparam logic [15:0] BASE = header_hec('0);

  for (genvar output_bit = 0; output_bit < 16; output_bit++) begin : g_bit
    assign hec[output_bit] = BASE[output_bit] ^ (^(covered & MASKS[output_bit]));
  end

endmodule
