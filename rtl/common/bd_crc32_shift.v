// CRC-32 zero-byte shift

module bd_crc32_shift #(
    parameter integer BYTES   = 1,
    parameter integer INVERSE = 0
) (
    input  wire [31:0] crc_in,
    output reg  [31:0] crc_out
);

  localparam [31:0] POLY = 32'hEDB8_8320;

  // Build the matrix column by column from unit vectors
  function automatic [1023:0] shift_matrix;
    input integer bytes;
    input integer inverse;
    reg [31:0] state;
    reg low;
    integer col;
    integer step;
    begin
      shift_matrix = 1024'd0;
      for (col = 0; col < 32; col = col + 1) begin
        state = 32'd1 << col;
        for (step = 0; step < 8 * bytes; step = step + 1) begin
          if (inverse != 0) begin
            low   = state[31];
            state = ((state ^ (low ? POLY : 32'd0)) << 1) | {31'd0, low};
          end else begin
            state = (state >> 1) ^ (state[0] ? POLY : 32'd0);
          end
        end
        shift_matrix[32*col+:32] = state;
      end
    end
  endfunction

  localparam [1023:0] MATRIX = shift_matrix(BYTES, INVERSE);

  integer col;

  // Sum the columns selected by the input bits
  always @(*) begin
    crc_out = 32'd0;
    for (col = 0; col < 32; col = col + 1) begin
      if (crc_in[col]) crc_out = crc_out ^ MATRIX[32*col+:32];
    end
  end

endmodule
