// Early NACK pick by lane cycle

module bd_pcs_snoop_pick (
    clk,
    rst_n,
    pass_c,
    found_c,
    rel_c,
    bd_pcs_snoop_valid,
    bd_pcs_snoop_msg
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_pcs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = BD_PCS_SNOOP_SLOTS;
  localparam integer REL_W = BD_PCS_SNOOP_REL_W;
  localparam integer DEPTH = BD_PCS_SNOOP_SPAN;
  localparam integer HIST = DEPTH * SLOTS;
  localparam integer NPOS = HIST + SLOTS;
  localparam integer AGE_W = 7;
  localparam integer EVENT_LSB = BD_MSG_EVENT_LSB - BD_PCS_MSG_LSB;
  localparam integer EVENT_W = BD_MSG_EVENT_W;
  localparam [EVENT_W-1:0] NEWER_MAX = {1'b0, {(EVENT_W - 1) {1'b1}}};

  input wire clk;
  input wire rst_n;
  input wire [SLOTS-1:0] pass_c;
  input wire [SLOTS*BD_MSG_W-1:0] found_c;
  input wire [SLOTS*REL_W-1:0] rel_c;
  output reg bd_pcs_snoop_valid;
  output reg [BD_MSG_W-1:0] bd_pcs_snoop_msg;

  // Keep the heads of the last lines
  // Position p holds slot p mod 4 of the line p / 4 lines back. The newer bits of every pair of
  // held heads are kept, so that the pick compares only the new line's numbers.
  reg [HIST-1:0] hist_pass;
  reg [HIST*BD_MSG_W-1:0] hist_msg;
  reg [HIST*REL_W-1:0] hist_rel;
  reg [HIST*HIST-1:0] hist_newer;

  // Gather the window of held and new heads
  reg [NPOS-1:0] win_pass;
  reg [NPOS*BD_MSG_W-1:0] win_msg;
  reg [NPOS*REL_W-1:0] win_rel;
  reg [NPOS*NPOS-1:0] newer;
  reg [EVENT_W-1:0] ahead;
  integer p;
  integer q;

  always @(*) begin
    win_pass = {hist_pass, pass_c};
    win_msg  = {hist_msg, found_c};
    win_rel  = {hist_rel, rel_c};
    newer    = {NPOS * NPOS{1'b0}};
    for (p = SLOTS; p < NPOS; p = p + 1) begin
      for (q = SLOTS; q < NPOS; q = q + 1) begin
        newer[NPOS*p+q] = hist_newer[HIST*(p-SLOTS)+q-SLOTS];
      end
    end

    // Compare each new head with every other head
    // Loss-event numbers are newer when ahead by 1 to 127 mod 256.
    for (p = 0; p < SLOTS; p = p + 1) begin
      for (q = 0; q < NPOS; q = q + 1) begin
        if (q >= p) begin
          ahead = win_msg[BD_MSG_W*p+EVENT_LSB+:EVENT_W] - win_msg[BD_MSG_W*q+EVENT_LSB+:EVENT_W];
          newer[NPOS*p+q] = (ahead != {EVENT_W{1'b0}}) && (ahead <= NEWER_MAX);
          newer[NPOS*q+p] = ahead > {1'b1, {(EVENT_W - 1) {1'b0}}};
        end
      end
    end
  end

  // Take the heads of the lane cycle that this line closes
  // A head with rel r closes its cycle r lines after its own, and is then r lines back.
  reg [BD_MSG_W-1:0] last_msg;
  reg last_valid;
  reg [AGE_W-1:0] last_age;
  reg [NPOS-1:0] member;
  reg [NPOS-1:0] cand;
  reg [NPOS-1:0] win;
  reg [BD_MSG_W-1:0] pick_msg;
  reg pick_valid;
  reg beaten;
  // Only the low bits of the line count are compared
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] depth;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (p = 0; p < NPOS; p = p + 1) begin
      depth = p / SLOTS;
      member[p] = win_pass[p] && (win_rel[REL_W*p+:REL_W] == depth[REL_W-1:0]);
      cand[p] = member[p] && !(last_valid && win_msg[BD_MSG_W*p+:BD_MSG_W] == last_msg);
    end

    // Find the newest head that is not a repeat, the earlier block on a tie
    // Every pair is judged on its own. Numbers that no copy in flight can have may form a
    // circle of newer heads, and then the cycle reports nothing.
    for (p = 0; p < NPOS; p = p + 1) begin
      beaten = 1'b0;
      for (q = 0; q < NPOS; q = q + 1) begin
        if (q != p && cand[q]) begin
          if (q / SLOTS > p / SLOTS || (q / SLOTS == p / SLOTS && q < p)) begin
            if (!newer[NPOS*p+q]) beaten = 1'b1;
          end else begin
            if (newer[NPOS*q+p]) beaten = 1'b1;
          end
        end
      end
      win[p] = cand[p] && !beaten;
    end

    pick_valid = win != {NPOS{1'b0}};
    pick_msg   = {BD_MSG_W{1'b0}};
    for (p = 0; p < NPOS; p = p + 1) begin
      if (win[p]) pick_msg = pick_msg | win_msg[BD_MSG_W*p+:BD_MSG_W];
    end
  end

  // Move the window on by one line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_pass <= {HIST{1'b0}};
    end else begin
      hist_pass <= win_pass[HIST-1:0];
    end
  end

  always @(posedge clk) begin
    hist_msg <= win_msg[HIST*BD_MSG_W-1:0];
    hist_rel <= win_rel[HIST*REL_W-1:0];
    for (p = 0; p < HIST; p = p + 1) begin
      for (q = 0; q < HIST; q = q + 1) begin
        hist_newer[HIST*p+q] <= newer[NPOS*p+q];
      end
    end
  end

  // Report the pick and hold it against repeats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_msg <= {BD_MSG_W{1'b0}};
      last_age <= {AGE_W{1'b0}};
      bd_pcs_snoop_valid <= 1'b0;
      bd_pcs_snoop_msg <= {BD_MSG_W{1'b0}};
    end else begin
      bd_pcs_snoop_valid <= pick_valid;
      if (pick_valid) bd_pcs_snoop_msg <= pick_msg;
      if (pick_valid) begin
        last_valid <= 1'b1;
        last_msg   <= pick_msg;
        last_age   <= {AGE_W{1'b0}};
      end else if (last_age == {AGE_W{1'b1}}) begin
        last_valid <= 1'b0;
      end else begin
        last_age <= last_age + 1'b1;
      end
    end
  end

endmodule
