// CRC-32 of a data chunk from zero state

module bd_crc32_data #(
    parameter integer BYTES = 16
) (
    input  wire [8*BYTES-1:0] data,
    output reg  [       31:0] crc
);

  localparam [31:0] POLY = 32'hEDB8_8320;
  localparam integer BITS = 8 * BYTES;

  // Take the CRC of each single-bit message
  function automatic [32*BITS-1:0] data_matrix;
    input integer bits;
    reg [31:0] state;
    integer col;
    integer step;
    begin
      data_matrix = {(32 * BITS) {1'b0}};
      for (col = 0; col < bits; col = col + 1) begin
        state = 32'd0;
        for (step = 0; step < bits; step = step + 1) begin
          state = state ^ {31'd0, (step == col)};
          state = (state >> 1) ^ (state[0] ? POLY : 32'd0);
        end
        data_matrix[32*col+:32] = state;
      end
    end
  endfunction

  localparam [32*BITS-1:0] MATRIX = data_matrix(BITS);

  integer col;

  // Sum the columns selected by the data bits
  always @(*) begin
    crc = 32'd0;
    for (col = 0; col < BITS; col = col + 1) begin
      if (data[col]) crc = crc ^ MATRIX[32*col+:32];
    end
  end

endmodule
