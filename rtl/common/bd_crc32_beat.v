// CRC-32 state at each segment of a beat

module bd_crc32_beat #(
    parameter integer SEGS      = 8,
    parameter integer SEG_BYTES = 16,
    parameter integer OUT_REG   = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        in_valid,
    input  wire [8*SEG_BYTES*SEGS-1:0] in_data,
    input  wire [            SEGS-1:0] in_sop,
    output wire [         32*SEGS-1:0] out_state
);

  localparam integer SEG_W = 8 * SEG_BYTES;

  // Partial CRC of every segment
  wire [32*SEGS-1:0] part;
  reg  [32*SEGS-1:0] part_s1;
  reg  [   SEGS-1:0] sop_s1;
  reg                valid_s1;
  reg  [       31:0] carry;

  genvar s;
  genvar j;
  generate
    for (s = 0; s < SEGS; s = s + 1) begin : g_part
      bd_crc32_data #(
          .BYTES(SEG_BYTES)
      ) u_part (
          .data(in_data[SEG_W*s+:SEG_W]),
          .crc (part[32*s+:32])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      sop_s1   <= {SEGS{1'b0}};
      part_s1  <= {(32 * SEGS) {1'b0}};
    end else begin
      valid_s1 <= in_valid;
      sop_s1   <= in_sop;
      part_s1  <= part;
    end
  end

  // Shift every earlier partial to each segment end
  wire [32*SEGS*SEGS-1:0] moved;
  wire [     32*SEGS-1:0] carry_moved;
  generate
    for (s = 0; s < SEGS; s = s + 1) begin : g_row
      for (j = 0; j < s; j = j + 1) begin : g_col
        bd_crc32_shift #(
            .BYTES(SEG_BYTES * (s - j))
        ) u_move (
            .crc_in (part_s1[32*j+:32]),
            .crc_out(moved[32*(SEGS*s+j)+:32])
        );
      end
      for (j = s; j < SEGS; j = j + 1) begin : g_none
        assign moved[32*(SEGS*s+j)+:32] = 32'd0;
      end
      bd_crc32_shift #(
          .BYTES(SEG_BYTES * (s + 1))
      ) u_carry (
          .crc_in (carry),
          .crc_out(carry_moved[32*s+:32])
      );
    end
  endgenerate

  // Combine the terms that belong to each segment's frame
  reg     [32*SEGS-1:0] state;
  reg                   reach;
  integer               e;
  integer               k;
  always @(*) begin
    state = {(32 * SEGS) {1'b0}};
    for (e = 0; e < SEGS; e = e + 1) begin
      state[32*e+:32] = part_s1[32*e+:32];
      reach = ~sop_s1[e];
      for (k = e - 1; k >= 0; k = k - 1) begin
        if (reach) state[32*e+:32] = state[32*e+:32] ^ moved[32*(SEGS*e+k)+:32];
        reach = reach & ~sop_s1[k];
      end
      if (reach) state[32*e+:32] = state[32*e+:32] ^ carry_moved[32*e+:32];
    end
  end

  // Carry the last segment into the next beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= 32'd0;
    end else if (valid_s1) begin
      carry <= state[32*(SEGS-1)+:32];
    end
  end

  // Register the states, or hand them on unregistered to a caller that
  // finishes the CRC in the same cycle
  generate
    if (OUT_REG != 0) begin : g_out_reg
      reg [32*SEGS-1:0] state_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_s2 <= {(32 * SEGS) {1'b0}};
        end else if (valid_s1) begin
          state_s2 <= state;
        end
      end

      assign out_state = state_s2;
    end else begin : g_out_comb
      assign out_state = state;
    end
  endgenerate

endmodule
