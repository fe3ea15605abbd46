// PRBS31 word step

module bd_lane_prbs31 (
    input  wire [ 30:0] hist,
    output wire [124:0] word,
    output wire [ 30:0] hist_next
);

  // Extend the history by one lane word, b[n] = b[n-28] ^ b[n-31]
  reg [155:0] ext;
  integer i;
  always @(*) begin
    ext = 156'd0;
    ext[30:0] = hist;
    for (i = 0; i < 125; i = i + 1) begin
      ext[31+i] = ext[i+3] ^ ext[i];
    end
  end

  assign word = ext[155:31];
  assign hist_next = ext[155:125];

endmodule
