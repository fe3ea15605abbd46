// Lane word to line mapping

module bd_lane_destripe_map (
    word,
    even,
    residue_in,
    sym,
    residue_out
);

  // Each module uses a few of the shared constants
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [BD_LINE_W-1:0] word;
  input wire even;
  input wire [BD_LANES * BD_LANE_HALF_W-1:0] residue_in;
  output reg [BD_LINE_W-1:0] sym;
  output reg [BD_LANES * BD_LANE_HALF_W-1:0] residue_out;

  // Line positions 0..3 finish the last four symbols of the previous line,
  // so the line starts four symbols early and every symbol is complete.
  // Both phases are mapped with constant positions and the phase picks one,
  // because a position that depends on the phase signal turns every slot
  // into a shifter across the whole line.
  integer lane;
  integer slot;
  integer phase;
  integer offset;
  integer pos;
  always @(*) begin
    sym = 1000'd0;
    offset = 0;
    pos = 0;
    residue_out = 40'd0;
    for (lane = 0; lane < BD_LANES; lane = lane + 1) begin
      for (phase = 0; phase < 2; phase = phase + 1) begin
        offset = (phase == 1) ? lane : ((lane + 4) % 8);
        if ((phase == 1) == even) begin
          if (offset < 4) begin
            for (slot = 0; slot < BD_LANE_SLOTS; slot = slot + 1) begin
              pos = 4 + offset + 8 * slot;
              sym[10*pos+:10] = word[BD_LANE_W*lane+10*slot+:10];
            end
            residue_out[5*lane+:5] = word[BD_LANE_W*lane+120+:5];
          end else begin
            pos = offset - 4;
            sym[10*pos+:10] = {word[BD_LANE_W*lane+:5], residue_in[5*lane+:5]};
            for (slot = 0; slot < BD_LANE_SLOTS; slot = slot + 1) begin
              pos = 4 + offset + 8 * slot;
              sym[10*pos+:10] = word[BD_LANE_W*lane+5+10*slot+:10];
            end
          end
        end
      end
    end
  end

endmodule
