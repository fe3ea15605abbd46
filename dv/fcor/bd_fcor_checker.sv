// fcor bound checker

module bd_fcor_checker #(
    parameter integer SYMS = 100,
    parameter integer POS = 136,
    parameter integer CHUNK_IDX_W = 2,
    parameter integer VERDICT_LAT = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   bd_fkes_valid,
    input logic                   bd_fsyn_syn_valid,
    input logic                   bd_fsyn_raw_valid,
    input logic                   bd_fsyn_dly_valid,
    input logic                   bd_fsyn_dly_cw_start,
    input logic                   bd_fcor_beat_valid,
    input logic                   bd_fcor_beat_poison,
    input logic                   bd_fcor_beat_first,
    input logic                   bd_fcor_beat_reseed,
    input logic                   bd_fcor_beat_byp,
    input logic                   bd_fcor_byp_valid,
    input logic                   bd_fcor_byp_bad,
    input logic                   bd_fcor_uncorr,
    input logic                   bd_fcor_ev_corr_cw,
    input logic                   bd_fcor_ev_uncorr_cw,
    input logic                   chien_run,
    input logic [CHUNK_IDX_W-1:0] chien_chunk,
    input logic [            1:0] bank_valid,
    input logic                   rd_hit,
    input logic                   rd_bank,
    input logic                   wr_en,
    input logic                   wr_bank,
    input logic [CHUNK_IDX_W-1:0] wr_chunk,
    input logic                   fy_done,
    input logic [            1:0] eng_act,
    input logic [            4:0] eng_line0,
    input logic [            4:0] eng_line1,
    input logic [            6:0] eng_off0,
    input logic [            6:0] eng_off1,
    input logic                   bank_q_full,
    input logic                   bank_q_push,
    input logic                   bank_q_pop,
    input logic                   bank_q_empty,
    input logic                   tag_q_push,
    input logic                   tag_q_full,
    input logic                   kes_q_full,
    input logic                   kes_q_push,
    input logic                   kes_q_pop,
    input logic                   kes_q_empty,
    input logic                   standin_pend
);

  localparam integer CHUNKS = 544 / POS;
  localparam integer CW_LINES = (544 + 2 * SYMS - 2) / SYMS;
  localparam logic [CHUNK_IDX_W-1:0] LAST_CHUNK = CHUNK_IDX_W'(CHUNKS - 1);

  int line_idx;
  int off;
  int first_sym;

  // Oldest symbol the engine on the written bank will still read
  always_comb begin
    line_idx = wr_bank ? int'(eng_line1) : int'(eng_line0);
    off = wr_bank ? int'(eng_off1) : int'(eng_off0);
    first_sym = (line_idx + 1) * SYMS - off;
  end

  // A new key equation result must not cut a running search short
  a_chien_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fkes_valid |-> !chien_run || chien_chunk == LAST_CHUNK);

  // Every key equation result gets its verdict at the fixed latency
  a_verdict_lat :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fkes_valid |-> ##VERDICT_LAT fy_done);
  a_verdict_only :
  assert property (@(posedge clk) disable iff (!rst_n) fy_done |-> $past(
      bd_fkes_valid, VERDICT_LAT
  ));

  // Every codeword leaving the buffer has its verdict, unless the line falls before its end
  a_verdict_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fsyn_dly_valid && bd_fsyn_dly_cw_start && !(rd_hit && bank_valid[rd_bank])
      |-> ##[1:CW_LINES-1] !bd_fsyn_dly_valid);

  // A chunk is rewritten only after its last read
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && eng_act[wr_bank] |-> POS * int'(wr_chunk) + POS - 1 < first_sym);

  // Syndromes follow the raw line that ends their codeword, where its number is taken
  a_syn_after_line :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fsyn_syn_valid |-> $past(
      bd_fsyn_raw_valid
  ));

  // Flag queues neither overflow nor underflow
  a_bank_q_over :
  assert property (@(posedge clk) disable iff (!rst_n) bank_q_push && bank_q_full |-> bank_q_pop);
  a_bank_q_under :
  assert property (@(posedge clk) disable iff (!rst_n) bank_q_pop |-> !bank_q_empty);
  a_tag_q_over :
  assert property (@(posedge clk) disable iff (!rst_n) tag_q_push |-> !tag_q_full);
  a_kes_q_over :
  assert property (@(posedge clk) disable iff (!rst_n) kes_q_push && kes_q_full |-> kes_q_pop);
  a_kes_q_under :
  assert property (@(posedge clk) disable iff (!rst_n) kes_q_pop |-> !kes_q_empty);

  // Beat flags are consistent
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fcor_beat_first || bd_fcor_beat_reseed |-> bd_fcor_beat_valid);
  a_reseed_first :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fcor_beat_reseed |-> bd_fcor_beat_first);
  a_byp_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      bd_fcor_beat_byp |-> bd_fcor_beat_valid && !bd_fcor_beat_poison);
  a_byp_bad :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fcor_byp_bad |-> bd_fcor_byp_valid);

  // Verdict events agree with each other
  a_uncorr_event :
  assert property (@(posedge clk) disable iff (!rst_n) bd_fcor_uncorr == bd_fcor_ev_uncorr_cw);
  a_corr_xor_uncorr :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bd_fcor_ev_corr_cw && bd_fcor_ev_uncorr_cw));

  // The stand-in beat is placed within two cycles
  a_standin_soon :
  assert property (@(posedge clk) disable iff (!rst_n) standin_pend |=> !standin_pend);

endmodule

bind bd_fcor bd_fcor_checker #(
    .SYMS(SYMS),
    .POS(POS),
    .CHUNK_IDX_W(CHUNK_IDX_W),
    .VERDICT_LAT(CHUNKS + BD_FCOR_VERDICT_EXTRA)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .bd_fkes_valid       (bd_fkes_valid),
    .bd_fsyn_syn_valid   (bd_fsyn_syn_valid),
    .bd_fsyn_raw_valid   (bd_fsyn_raw_valid),
    .bd_fsyn_dly_valid   (bd_fsyn_dly_valid),
    .bd_fsyn_dly_cw_start(bd_fsyn_dly_cw_start),
    .bd_fcor_beat_valid  (bd_fcor_beat_valid),
    .bd_fcor_beat_poison (bd_fcor_beat_poison),
    .bd_fcor_beat_first  (bd_fcor_beat_first),
    .bd_fcor_beat_reseed (bd_fcor_beat_reseed),
    .bd_fcor_beat_byp    (bd_fcor_beat_byp),
    .bd_fcor_byp_valid   (bd_fcor_byp_valid),
    .bd_fcor_byp_bad     (bd_fcor_byp_bad),
    .bd_fcor_uncorr      (bd_fcor_uncorr),
    .bd_fcor_ev_corr_cw  (bd_fcor_ev_corr_cw),
    .bd_fcor_ev_uncorr_cw(bd_fcor_ev_uncorr_cw),
    .chien_run           (u_chien.run),
    .chien_chunk         (u_chien.chunk),
    .bank_valid          (u_store.bank_valid),
    .rd_hit              (u_seq.bd_fcor_sq_rd_hit),
    .rd_bank             (u_seq.bd_fcor_sq_rd_bank),
    .wr_en               (u_store.bd_fcor_fy_wr_en),
    .wr_bank             (u_store.bd_fcor_fy_wr_bank),
    .wr_chunk            (u_forney.bd_fcor_fy_wr_chunk),
    .fy_done             (u_forney.bd_fcor_fy_done),
    .eng_act             (u_store.eng_act),
    .eng_line0           (u_store.eng_line[4:0]),
    .eng_line1           (u_store.eng_line[9:5]),
    .eng_off0            (u_store.eng_off[6:0]),
    .eng_off1            (u_store.eng_off[13:7]),
    .bank_q_full         (u_seq.u_kes_q.bd_fcor_fq_full),
    .bank_q_push         (u_seq.u_kes_q.bd_fcor_fq_push),
    .bank_q_pop          (u_seq.u_kes_q.bd_fcor_fq_pop),
    .bank_q_empty        (u_seq.u_kes_q.bd_fcor_fq_empty),
    .tag_q_push          (u_seq.bd_fsyn_syn_valid),
    .tag_q_full          (u_seq.wr_ptr == {~u_seq.rd_ptr[3], u_seq.rd_ptr[2:0]}),
    .kes_q_full          (u_mode.u_kes_q.bd_fcor_fq_full),
    .kes_q_push          (u_mode.u_kes_q.bd_fcor_fq_push),
    .kes_q_pop           (u_mode.u_kes_q.bd_fcor_fq_pop),
    .kes_q_empty         (u_mode.u_kes_q.bd_fcor_fq_empty),
    .standin_pend        (u_asm.standin_pend)
);
