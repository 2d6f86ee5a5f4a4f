// CRC-32 over one link beat

module bvx_crc32_beat
  import bvx_pkg::*;
(
  input  logic [      31:0] state,
  input  logic [LINK_W-1:0] beat,
  output logic [      31:0] next_state
);

  localparam int unsigned INPUT_W = 32 + LINK_W;

  typedef logic [31:0][INPUT_W-1:0] mask_table_t;

  // Find each output bit's inputs by running the serial update on one input bit at a time. The
  // update is linear, so every output bit is the XOR of the inputs in its mask, which gives a
  // balanced tree instead of the byte-serial chain.
  function automatic mask_table_t crc_masks();
    mask_table_t        masks;
    logic [INPUT_W-1:0] single;
    logic [       31:0] column;
    masks = '0;
    for (int input_bit = 0; input_bit < INPUT_W; input_bit++) begin
      single = INPUT_W'(1) << input_bit;
      column = crc32_beat(single[31:0], single[INPUT_W-1:32], '1);
      for (int output_bit = 0; output_bit < 32; output_bit++) begin
        masks[output_bit][input_bit] = column[output_bit];
      end
    end
    return masks;
  endfunction

  localparam mask_table_t MASKS = crc_masks();

  for (genvar output_bit = 0; output_bit < 32; output_bit++) begin : g_bit
    assign next_state[output_bit] = ^({beat, state} & MASKS[output_bit]);
  end

endmodule
