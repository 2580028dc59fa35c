// Lookup key hash

module kgw_hash (
    input  logic [63:0] key,
    output logic [31:0] crc32,
    output logic [31:0] crc32c
);

  localparam logic [31:0] CRC32_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] CRC32C_POLY = 32'h1EDC_6F41;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // Shift the key in from bit 63 down, without reflection or final inversion
  always_comb begin
    logic [31:0] state32;
    logic [31:0] state32c;
    state32  = CRC_INIT;
    state32c = CRC_INIT;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      state32  = {state32[30:0], 1'b0} ^ ((state32[31] ^ key[bit_index]) ? CRC32_POLY : '0);
      state32c = {state32c[30:0], 1'b0} ^ ((state32c[31] ^ key[bit_index]) ? CRC32C_POLY : '0);
    end
    crc32  = state32;
    crc32c = state32c;
  end

endmodule
