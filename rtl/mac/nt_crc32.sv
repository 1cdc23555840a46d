module nt_crc32 #(
    parameter  int BYTES  = 8,
    localparam int DATA_W = 8 * BYTES
) (
    input  logic [      31:0] crc_in,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc_out
);

  // reflected IEEE 802.3 polynomial; byte 0 of data goes first, least significant bit first
  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam int TERM_W = 32 + DATA_W;

  typedef logic [TERM_W-1:0] term_mask_t;
  typedef term_mask_t [31:0] matrix_t;

  // The XOR matrix is worked out at elaboration by running the serial register over masks of
  // the inputs, so each output bit below is one XOR tree over {data, crc_in}.
  function automatic matrix_t build_matrix();
    matrix_t    lfsr;
    term_mask_t feedback;
    for (int i = 0; i < 32; i++) begin
      lfsr[i] = '0;
      lfsr[i][i] = 1'b1;
    end
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      feedback = lfsr[0];
      feedback[32+bit_index] = ~feedback[32+bit_index];
      for (int i = 0; i < 31; i++) begin
        lfsr[i] = POLY[i] ? (lfsr[i+1] ^ feedback) : lfsr[i+1];
      end
      lfsr[31] = feedback;
    end
    return lfsr;
  endfunction

  localparam matrix_t MATRIX = build_matrix();

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      crc_out[i] = ^({data, crc_in} & MATRIX[i]);
    end
  end

endmodule
