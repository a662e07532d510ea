// CRC-32 of the Ethernet polynomial over the kept bytes of one 64-bit word.
module mst_crc32_d64 (
    input  wire [31:0] crc_in,  // running register, not inverted
    input  wire [63:0] data,    // lane 0 in bits 7:0
    input  wire [ 7:0] keep,    // contiguous lanes
    output reg  [31:0] crc_out
);

  localparam [31:0] POLY = 32'hedb88320;  // bit-reversed 0x04c11db7

  integer lane;

  // Lanes are taken in wire order, so a keep that starts above lane 0 needs
  // no shift and a keep that ends below lane 7 needs no length decode.
  function [31:0] crc_byte;
    input [31:0] crc;
    input [7:0] value;
    integer bit_index;
    begin
      crc_byte = crc;
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        crc_byte = (crc_byte >> 1) ^ (POLY & {32{crc_byte[0] ^ value[bit_index]}});
      end
    end
  endfunction

  always @(*) begin
    crc_out = crc_in;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if (keep[lane]) begin
        crc_out = crc_byte(crc_out, data[8*lane+:8]);
      end
    end
  end

endmodule
