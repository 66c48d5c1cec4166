// One AES encryption round, the last one without MixColumns

module ime_aes_round #(
    parameter bit Last = 1'b0
) (
    input  logic [ime_pkg::BlockWidth-1:0] state_i,
    input  logic [ime_pkg::BlockWidth-1:0] round_key_i,
    output logic [ime_pkg::BlockWidth-1:0] state_o
);

  localparam int unsigned StateBytes = 16;
  localparam int unsigned Columns = 4;
  localparam int unsigned BlockWidth = ime_pkg::BlockWidth;

  // Byte n sits in bits [127-8n -: 8], column c holds bytes 4c to 4c+3
  logic [StateBytes-1:0][7:0] in_bytes;
  logic [StateBytes-1:0][7:0] sub_bytes;
  logic [BlockWidth-1:0] shifted;
  logic [BlockWidth-1:0] mixed;
  logic [StateBytes-1:0][7:0] pair_sum;
  logic [Columns-1:0][7:0] column_sum;

  // Multiply one byte by x in GF(2^8)
  function automatic logic [7:0] xtime(logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // SubBytes
  for (genvar n = 0; n < StateBytes; n++) begin : g_byte
    assign in_bytes[n] = state_i[BlockWidth-1-8*n-:8];
  end

  ime_aes_sbox #(
      .Bytes(StateBytes)
  ) u_sbox (
      .data_i(in_bytes),
      .data_o(sub_bytes)
  );

  // ShiftRows, row r rotates left by r columns
  always_comb begin
    for (int c = 0; c < Columns; c++) begin
      for (int r = 0; r < 4; r++) begin
        shifted[BlockWidth-1-8*(4*c+r)-:8] = sub_bytes[4*((c+r)%Columns)+r];
      end
    end
  end

  // MixColumns, each output byte as 2 (s_r + s_r+1) + s_r + the column's sum, which shares
  // the pair sums and the column sum between the four rows
  always_comb begin
    for (int c = 0; c < Columns; c++) begin
      for (int r = 0; r < 4; r++) begin
        pair_sum[4*c+r] = shifted[BlockWidth-1-8*(4*c+r)-:8]
                          ^ shifted[BlockWidth-1-8*(4*c+(r+1)%4)-:8];
      end
      column_sum[c] = pair_sum[4*c] ^ pair_sum[4*c+2];
      for (int r = 0; r < 4; r++) begin
        mixed[BlockWidth-1-8*(4*c+r)-:8] = xtime(pair_sum[4*c+r]) ^
            shifted[BlockWidth-1-8*(4*c+r)-:8] ^ column_sum[c];
      end
    end
  end

  assign state_o = (Last ? shifted : mixed) ^ round_key_i;

endmodule
