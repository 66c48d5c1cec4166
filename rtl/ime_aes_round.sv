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
  localparam logic [BlockWidth-1:0] ByteLow7 = {StateBytes{8'h7f}};
  localparam logic [BlockWidth-1:0] ByteHigh = {StateBytes{8'h80}};

  // Byte n sits in bits [127-8n -: 8], column c holds bytes 4c to 4c+3
  logic [StateBytes-1:0][7:0] in_bytes;
  logic [StateBytes-1:0][7:0] sub_bytes;
  logic [BlockWidth-1:0] shifted;
  logic [BlockWidth-1:0] mixed;

  // xtime on every byte at once
  function automatic logic [BlockWidth-1:0] xtime(logic [BlockWidth-1:0] value);
    logic [BlockWidth-1:0] high;
    high = value & ByteHigh;
    return ((value & ByteLow7) << 1) ^ (high >> 7) ^ (high >> 6) ^ (high >> 4) ^ (high >> 3);
  endfunction

  // Every column word rotated up by the given number of bytes
  function automatic logic [BlockWidth-1:0] rotate_columns(logic [BlockWidth-1:0] value,
                                                           int unsigned bytes);
    logic [BlockWidth-1:0] result;
    for (int c = 0; c < Columns; c++) begin
      result[32*c+:32] = (value[32*c+:32] << (8 * bytes)) | (value[32*c+:32] >> (32 - 8 * bytes));
    end
    return result;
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

  // MixColumns
  assign mixed = xtime(
      shifted
  ) ^ xtime(
      rotate_columns(shifted, 1)
  ) ^ rotate_columns(
      shifted, 1
  ) ^ rotate_columns(
      shifted, 2
  ) ^ rotate_columns(
      shifted, 3
  );

  assign state_o = (Last ? shifted : mixed) ^ round_key_i;

endmodule
