// PCS assertions

module bd_pcs_tx_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bd_lane_req,
    input logic        bd_pcs_req,
    input logic        fault_local_now,
    input logic        fault_remote_now,
    input logic        bd_pcs_msg_ready,
    input logic        msg_valid,
    input logic        msg_nack,
    input logic [ 2:0] queue_count,
    input logic [ 5:0] nack_left,
    input logic [ 1:0] msg_placed,
    input logic [ 3:0] queue_credit,
    input logic [63:0] queue_word[4],
    input logic [11:0] msg_ack,
    input logic        nack_pend_valid,
    input logic        nack_pend_urgent,
    input logic        link_down,
    input logic        valid_s1,
    input logic        req_d2,
    input logic        bd_pcs_slot_req,
    input logic        bd_pcs_slot_notice,
    input logic        nack_start,
    input logic        line_open,
    input logic        cut_rest,
    input logic        bd_pcs_ev_cut
);

  `include "bd_pcs_model.svh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Request passes through in one cycle, except for a beat sent as fault or IDLE words
  a_req_pass : assert property (bd_pcs_req == ($past(bd_lane_req) && !$past(fault_local_now || fault_remote_now)));

  // Beat timing through the MAC and stage 1
  a_beat_lat : assert property (bd_pcs_req |-> ##3 valid_s1);
  a_s1_only : assert property (valid_s1 |-> $past(req_d2));

  // A NACK's slot request follows exactly NACK_NOTICE cycles of notice, and the
  // notice ends as the request rises
  int notice_run = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) notice_run <= 0;
    else if (!bd_pcs_slot_notice) notice_run <= 0;
    else if (notice_run < 31) notice_run <= notice_run + 1;
  end

  a_notice_lead : assert property (nack_start |-> bd_pcs_slot_notice && notice_run == NACK_NOTICE - 1);
  a_notice_fixed : assert property (notice_run <= NACK_NOTICE);
  a_notice_request : assert property (nack_start && !link_down |=> bd_pcs_slot_req && !bd_pcs_slot_notice);
  a_notice_idle : assert property (bd_pcs_slot_notice |-> nack_left == 6'd0);

  // A frame cut on the line is counted once and its rest is held back
  a_cut_apart : assert property (!(line_open && cut_rest));
  a_cut_rest : assert property (bd_pcs_ev_cut |-> cut_rest && !line_open);

  // Queue stays in range and never pops empty
  a_queue_range : assert property (queue_count <= 3'd4);
  a_pop_nonempty : assert property ({1'b0, msg_placed} <= queue_count);
  a_ready_full : assert property (queue_count == 3'd4 && !msg_nack |-> !bd_pcs_msg_ready);
  a_nack_ready : assert property (msg_nack && !link_down && (!nack_pend_valid || !nack_pend_urgent)
      |-> bd_pcs_msg_ready);
  a_nack_range : assert property (nack_left <= 6'd32);
  a_nack_hold : assert property (nack_pend_valid && nack_left != 6'd0 && !link_down |=> nack_pend_valid);

  // Nothing is taken or kept while the link is down
  a_down_ready : assert property (link_down |-> !bd_pcs_msg_ready);
  a_down_empty : assert property (link_down |=> queue_count == 3'd0 && nack_left == 6'd0 && !nack_pend_valid);
  a_accept_nack : assert property (msg_valid && bd_pcs_msg_ready && msg_nack |=> nack_pend_valid);

  // An ACK_CREDIT that asked for no slot never queues behind another
  a_credit_marks : assert property ($countones(queue_credit) <= queue_count);

  // Queued ACK_CREDIT words follow E with a good check
  for (genvar i = 0; i < 4; i++) begin : g_live
    a_live_check : assert property (queue_credit[i] |->
        queue_word[i][63:56] == mdl_check(queue_word[i][55:8]));
    a_live_ack : assert property (queue_credit[i] && $past(queue_credit[i]) |->
        queue_word[i][23:12] == $past(msg_ack));
  end

endmodule

module bd_pcs_rx_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       bd_fcor_beat_valid,
    input logic       bd_lane_rx_align,
    input logic       bd_pcs_rx_valid,
    input logic [3:0] bd_pcs_rx_poison,
    input logic       bd_pcs_rx_local_fault,
    input logic       known_s1,
    input logic       valid_s1,
    input logic       now_valid,
    input logic       byp_valid,
    input logic       byp_need,
    input logic [4:0] verdict_seen
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Fixed receive latency
  a_rx_lat : assert property (bd_fcor_beat_valid |-> ##2 bd_pcs_rx_valid);
  a_rx_only : assert property (bd_pcs_rx_valid |-> $past(bd_fcor_beat_valid, 2));

  // Beats without scrambler state leave poisoned
  a_unknown_poison : assert property (valid_s1 && !known_s1 |=> bd_pcs_rx_poison == 4'hF);

  // Local fault follows alignment
  a_local_fault : assert property (!bd_lane_rx_align |=> bd_pcs_rx_local_fault);

  // A bypass codeword finds its verdict, and its waiting beats never meet a beat of the FEC path
  a_verdict_seen : assert property (byp_need |-> verdict_seen != 5'd0);
  a_paths_apart : assert property (!(now_valid && byp_valid));

endmodule

module bd_pcs_snoop_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bd_lane_rx_align,
    input logic [ 3:0] pass_c,
    input logic [11:0] rel_c
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing is found on an unaligned line
  a_no_align : assert property (!bd_lane_rx_align |-> ##3 pass_c == 4'd0);

  // Every passing head closes its lane cycle within the held lines
  for (genvar slot = 0; slot < 4; slot++) begin : g_rel
    a_rel_range : assert property (pass_c[slot] |-> rel_c[3*slot+:3] <= 3'd4);
  end

endmodule

module bd_pcs_snoop_pick_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        bd_pcs_snoop_valid,
    input logic [19:0] member,
    input logic [19:0] win
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reports come only from a head of the closed lane cycle, and one at a time
  a_report_member : assert property (bd_pcs_snoop_valid |-> $past(member) != 20'd0);
  a_one_pick : assert property ($onehot0(win));

endmodule

bind bd_pcs_tx bd_pcs_tx_checker u_tx_checker (.*);
bind bd_pcs_rx bd_pcs_rx_checker u_rx_checker (.*);
bind bd_pcs_snoop bd_pcs_snoop_checker u_snoop_checker (.*);
bind bd_pcs_snoop_pick bd_pcs_snoop_pick_checker u_pick_checker (.*);
