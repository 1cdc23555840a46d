module nt_crc32_tail (
    input  logic [31:0] crc_in,
    input  logic [63:0] data,
    input  logic [ 3:0] bytes,
    output logic [31:0] crc_out
);

  // one XOR tree for each length of a last word; any other count takes all eight bytes
  logic [31:0] crc_of[1:8];

  for (genvar length = 1; length <= 8; length++) begin : g_length
    nt_crc32 #(
        .BYTES(length)
    ) u_crc (
        .crc_in (crc_in),
        .data   (data[8*length-1:0]),
        .crc_out(crc_of[length])
    );
  end

  always_comb begin
    crc_out = crc_of[8];
    for (int length = 1; length < 8; length++) begin
      if (bytes == 4'(length)) begin
        crc_out = crc_of[length];
      end
    end
  end

endmodule
