// MAC receive frame delineation

module bd_mrx_delin (
    input  wire          clk,
    input  wire          rst_n,
    // beat stream from the crossing
    input  wire          bd_cdc_valid,
    input  wire [1023:0] bd_cdc_words,
    input  wire [  15:0] bd_cdc_ctrl,
    input  wire [   3:0] bd_cdc_poison,
    input  wire          bd_cdc_first,
    input  wire          bd_cdc_byp,
    input  wire [  11:0] bd_cdc_age,
    input  wire          bd_cdc_verdict_valid,
    input  wire          bd_cdc_verdict_bad,
    // segments completed this beat, written at the end of the cycle
    output reg  [1394:0] bd_mrx_delin_seg,
    output reg  [   3:0] bd_mrx_delin_count,
    // end of a frame whose last segment is already buffered
    output reg           bd_mrx_delin_patch,
    output reg  [   2:0] bd_mrx_delin_patch_status,
    // last buffered segment belongs to an open frame
    output reg           bd_mrx_delin_tail_open,
    input  wire [  79:0] time_now,
    // frames that reached their first byte, with their start time and age
    output reg  [   1:0] bd_mrx_delin_sof_s1,
    output reg  [ 159:0] bd_mrx_delin_sof_time_s1,
    output reg  [   5:0] bd_mrx_delin_sof_age_s1,
    output reg  [   1:0] bd_mrx_delin_sof_byp_s1,
    // messages, one a block
    output reg  [   3:0] bd_mrx_msg_valid,
    output reg  [ 191:0] bd_mrx_msg,
    // events
    output reg  [   2:0] bd_mrx_ev_msg_drop,
    output reg  [   2:0] bd_mrx_ev_empty_frame,
    output reg           bd_mrx_ev_verdict_bad
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SW = BD_MRX_SE_W;

  // Verdicts wait here for the first beat of their codeword
  reg  [BD_MRX_VERDICT_DEPTH-1:0] verdict_q;
  reg  [                     2:0] verdict_fill;
  reg                             cw_bad;
  wire                            need = bd_cdc_valid & bd_cdc_byp & bd_cdc_first;
  wire                            q_empty = (verdict_fill == 3'd0);
  wire                            head_bad = q_empty ? bd_cdc_verdict_bad : verdict_q[0];
  wire                            bad_now = need ? head_bad : cw_bad;
  wire                            q_pop = need & ~q_empty;
  wire                            q_push = bd_cdc_verdict_valid & ~(need & q_empty);
  wire [                     3:0] poisoned = bd_cdc_poison | {4{bd_cdc_byp & bad_now}};

  reg  [BD_MRX_VERDICT_DEPTH-1:0] verdict_shift;
  reg  [                     2:0] verdict_fill_n;
  always @(*) begin
    verdict_shift  = q_pop ? {1'b0, verdict_q[BD_MRX_VERDICT_DEPTH-1:1]} : verdict_q;
    verdict_fill_n = verdict_fill - {2'd0, q_pop};
    if (q_push) begin
      verdict_shift[verdict_fill_n[1:0]] = bd_cdc_verdict_bad;
      verdict_fill_n = verdict_fill_n + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q    <= {BD_MRX_VERDICT_DEPTH{1'b0}};
      verdict_fill <= 3'd0;
      cw_bad       <= 1'b0;
    end else begin
      verdict_q    <= verdict_shift;
      verdict_fill <= verdict_fill_n;
      if (need) cw_bad <= head_bad;
    end
  end

  // Frame state carried between beats
  reg                               f_in;
  reg     [  BD_MRX_HALF_CNT_W-1:0] f_halves;
  reg     [                    2:0] f_class;
  reg     [                   11:0] f_seq;
  reg     [                    1:0] f_replay;
  reg     [                   79:0] f_time;
  reg     [                    2:0] f_age;
  reg                               f_byp;
  reg                               pend;
  reg     [                 SW-1:0] pend_seg;
  reg                               tail_open;

  // Working copies for the walk
  reg                               in_n;
  reg     [  BD_MRX_HALF_CNT_W-1:0] halves_n;
  reg     [                    2:0] class_n;
  reg     [                   11:0] seq_n;
  reg     [                    1:0] replay_n;
  reg     [                   79:0] time_n;
  reg     [                    2:0] age_n;
  reg                               byp_n;
  reg                               here;
  reg     [SW*BD_MRX_BEAT_SEGS-1:0] seg_c;
  reg     [                    3:0] seg;
  reg                               par;
  reg                               patch_c;
  reg     [                    2:0] patch_status_c;
  reg     [                    1:0] sof_c;
  reg     [                  159:0] sof_time_c;
  reg     [                    5:0] sof_age_c;
  reg     [                    1:0] sof_byp_c;
  reg     [                    3:0] msg_valid_c;
  reg     [                  191:0] msg_c;
  reg     [                    2:0] msg_drop_c;
  reg     [                    2:0] empty_c;
  reg     [                    1:0] nsof;

  reg     [                   63:0] word;
  reg                               ctrl;
  reg     [                    3:0] wtype;
  reg                               half;
  reg     [                    3:0] hbytes;
  reg     [                   63:0] hdata;
  reg                               ends;
  reg     [                    2:0] status;
  reg                               starts;
  reg     [                    3:0] last;
  integer                           w;
  integer                           b;

  // Walk the words in order
  always @(*) begin
    in_n           = f_in;
    halves_n       = f_halves;
    class_n        = f_class;
    seq_n          = f_seq;
    replay_n       = f_replay;
    time_n         = f_time;
    age_n          = f_age;
    byp_n          = f_byp;
    here           = pend;
    seg_c          = {(SW * BD_MRX_BEAT_SEGS) {1'b0}};
    seg            = 4'd0;
    par            = pend;
    patch_c        = 1'b0;
    patch_status_c = BD_ST_OK;
    sof_c          = 2'd0;
    sof_time_c     = 160'd0;
    sof_age_c      = 6'd0;
    sof_byp_c      = 2'd0;
    msg_valid_c    = 4'd0;
    msg_c          = 192'd0;
    msg_drop_c     = 3'd0;
    empty_c        = 3'd0;
    nsof           = 2'd0;
    word           = 64'd0;
    ctrl           = 1'b0;
    wtype          = 4'd0;
    half           = 1'b0;
    hbytes         = 4'd0;
    hdata          = 64'd0;
    ends           = 1'b0;
    status         = BD_ST_OK;
    starts         = 1'b0;
    last           = 4'd0;
    if (pend) seg_c[0+:SW] = pend_seg;
    for (w = 0; w < BD_WORDS_PER_BEAT; w = w + 1) begin
      word   = bd_cdc_words[64*w+:64];
      ctrl   = bd_cdc_ctrl[w];
      wtype  = word[3:0];
      half   = 1'b0;
      hbytes = 4'd8;
      hdata  = word;
      ends   = 1'b0;
      status = BD_ST_OK;
      starts = 1'b0;
      if (bd_cdc_valid) begin
        // Classify the word
        if (poisoned[w/4]) begin
          ends   = in_n;
          status = BD_ST_POISON;
        end else if (!ctrl) begin
          half = in_n;
        end else if (wtype == BD_T_START) begin
          ends   = in_n;
          status = BD_ST_ERROR;
          starts = 1'b1;
        end else if (wtype >= BD_T_TERM0) begin
          half   = in_n & (wtype != BD_T_TERM0);
          hbytes = {1'b0, wtype[2:0]};
          hdata  = {8'd0, word[63:8]};
          ends   = in_n;
        end else if (wtype == BD_T_ABORT) begin
          ends   = in_n;
          status = BD_ST_RETRY;
        end else if (wtype == BD_T_MSG) begin
          if (msg_valid_c[w/4]) begin
            msg_drop_c = msg_drop_c + 3'd1;
          end else begin
            msg_valid_c[w/4] = 1'b1;
            msg_c[48*(w/4)+:48] = word[55:8];
          end
        end else if ((wtype != BD_T_IDLE) && (wtype != BD_T_SLOT)) begin
          ends   = in_n;
          status = BD_ST_ERROR;
        end

        // Place a half. A frame past the maximum keeps its first byte over the
        // limit and ends there, since the length is known only at that byte.
        if (half) begin
          if (halves_n >= BD_MRX_MAX_HALVES[BD_MRX_HALF_CNT_W-1:0]) begin
            hbytes = 4'd1;
            ends   = 1'b1;
            status = BD_ST_LENGTH;
          end
          for (b = 0; b < 8; b = b + 1) begin
            if (b >= hbytes) hdata[8*b+:8] = 8'd0;
          end
          seg_c[SW*seg+64*par+:64] = hdata;
          seg_c[SW*seg+BD_MRX_SE_EMPTY+:4] = par ? (4'd8 - hbytes) : (4'd0 - hbytes);
          if (halves_n == {BD_MRX_HALF_CNT_W{1'b0}}) begin
            seg_c[SW*seg+BD_MRX_SE_SOP] = 1'b1;
            seg_c[SW*seg+BD_MRX_SE_CLASS+:3] = class_n;
            seg_c[SW*seg+BD_MRX_SE_SEQ+:12] = seq_n;
            seg_c[SW*seg+BD_MRX_SE_REPLAY+:2] = replay_n;
            if (nsof != 2'd2) begin
              seg_c[SW*seg+BD_MRX_SE_TS] = 1'b1;
              sof_c[nsof[0]] = 1'b1;
              sof_time_c[80*nsof[0]+:80] = time_n;
              sof_age_c[3*nsof[0]+:3] = age_n;
              sof_byp_c[nsof[0]] = byp_n;
              nsof = nsof + 2'd1;
            end
          end
          here = 1'b1;
          if (par) seg = seg + 4'd1;
          par = ~par;
          halves_n = halves_n + 1'b1;
        end

        // Close the frame on its last segment
        if (ends) begin
          // Only the last half of a frame can be short of eight bytes
          if ((status == BD_ST_OK) && ((halves_n < BD_MRX_MIN_HALVES) ||
                                       ((halves_n == BD_MRX_MIN_HALVES) && half &&
                                        (hbytes != 4'd8))))
            status = BD_ST_LENGTH;
          if (halves_n == {BD_MRX_HALF_CNT_W{1'b0}}) begin
            empty_c = empty_c + 3'd1;
          end else if (par) begin
            seg_c[SW*seg+BD_MRX_SE_EOP] = 1'b1;
            seg_c[SW*seg+BD_MRX_SE_STATUS+:3] = status;
            seg = seg + 4'd1;
            par = 1'b0;
          end else if (here) begin
            last = seg - 4'd1;
            seg_c[SW*last+BD_MRX_SE_EOP] = 1'b1;
            seg_c[SW*last+BD_MRX_SE_STATUS+:3] = status;
          end else begin
            patch_c = 1'b1;
            patch_status_c = status;
          end
          in_n = 1'b0;
        end

        // Open a new frame
        if (starts) begin
          in_n     = 1'b1;
          halves_n = {BD_MRX_HALF_CNT_W{1'b0}};
          class_n  = word[22:20];
          seq_n    = word[19:8];
          replay_n = word[24:23];
          here     = 1'b0;
          time_n   = time_now;
          age_n    = bd_cdc_age[3*(w/4)+:3];
          byp_n    = bd_cdc_byp;
        end
      end
    end
  end

  // Hand the segments to the buffer
  always @(*) begin
    bd_mrx_delin_seg          = seg_c;
    bd_mrx_delin_count        = seg;
    bd_mrx_delin_patch        = patch_c;
    bd_mrx_delin_patch_status = patch_status_c;
    if (seg != 4'd0) bd_mrx_delin_tail_open = in_n & ~par & here;
    else bd_mrx_delin_tail_open = tail_open & ~patch_c;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in                     <= 1'b0;
      f_halves                 <= {BD_MRX_HALF_CNT_W{1'b0}};
      f_class                  <= 3'd0;
      f_seq                    <= 12'd0;
      f_replay                 <= 2'd0;
      f_time                   <= 80'd0;
      f_age                    <= 3'd0;
      f_byp                    <= 1'b0;
      pend                     <= 1'b0;
      tail_open                <= 1'b0;
      bd_mrx_delin_sof_s1      <= 2'd0;
      bd_mrx_delin_sof_time_s1 <= 160'd0;
      bd_mrx_delin_sof_age_s1  <= 6'd0;
      bd_mrx_delin_sof_byp_s1  <= 2'd0;
      bd_mrx_msg_valid         <= 4'd0;
      bd_mrx_ev_msg_drop       <= 3'd0;
      bd_mrx_ev_empty_frame    <= 3'd0;
      bd_mrx_ev_verdict_bad    <= 1'b0;
    end else begin
      f_in                     <= in_n;
      f_halves                 <= halves_n;
      f_class                  <= class_n;
      f_seq                    <= seq_n;
      f_replay                 <= replay_n;
      f_time                   <= time_n;
      f_age                    <= age_n;
      f_byp                    <= byp_n;
      pend                     <= in_n & par;
      tail_open                <= bd_mrx_delin_tail_open;
      bd_mrx_delin_sof_s1      <= sof_c;
      bd_mrx_delin_sof_time_s1 <= sof_time_c;
      bd_mrx_delin_sof_age_s1  <= sof_age_c;
      bd_mrx_delin_sof_byp_s1  <= sof_byp_c;
      bd_mrx_msg_valid         <= msg_valid_c;
      bd_mrx_ev_msg_drop       <= msg_drop_c;
      bd_mrx_ev_empty_frame    <= empty_c;
      bd_mrx_ev_verdict_bad    <= need & head_bad;
    end
  end

  // Payload registers need no reset
  always @(posedge clk) begin
    bd_mrx_msg <= msg_c;
    if (in_n & par) pend_seg <= seg_c[SW*seg+:SW];
  end

endmodule
