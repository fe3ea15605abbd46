// MAC receive frame delineation

module bd_mrx_delin (
    clk,
    rst_n,
    bd_cdc_valid,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    bd_cdc_verdict_valid,
    bd_cdc_verdict_bad,
    bd_mrx_delin_seg,
    bd_mrx_delin_count,
    bd_mrx_delin_patch,
    bd_mrx_delin_patch_status,
    bd_mrx_delin_tail_open,
    time_now,
    bd_mrx_delin_sof_s1,
    bd_mrx_delin_sof_time_s1,
    bd_mrx_delin_sof_age_s1,
    bd_mrx_delin_sof_byp_s1,
    bd_mrx_msg_valid,
    bd_mrx_msg,
    bd_mrx_ev_msg_drop,
    bd_mrx_ev_empty_frame,
    bd_mrx_ev_verdict_bad
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;

  // beat stream from the crossing
  input wire bd_cdc_valid;
  input wire [BD_WORDS_W-1:0] bd_cdc_words;
  input wire [BD_WORDS_PER_BEAT-1:0] bd_cdc_ctrl;
  input wire [BD_BLOCKS_PER_BEAT-1:0] bd_cdc_poison;
  input wire bd_cdc_first;
  input wire bd_cdc_byp;
  input wire [BD_BLOCKS_PER_BEAT * BD_MRX_AGE_W-1:0] bd_cdc_age;
  input wire bd_cdc_verdict_valid;
  input wire bd_cdc_verdict_bad;

  // segments completed this beat, written at the end of the cycle
  output reg [BD_MRX_BEAT_SEGS * BD_MRX_SE_W-1:0] bd_mrx_delin_seg;
  output reg [BD_MRX_COUNT_W-1:0] bd_mrx_delin_count;

  // end of a frame whose last segment is already buffered
  output reg bd_mrx_delin_patch;
  output reg [BD_MRX_STATUS_W-1:0] bd_mrx_delin_patch_status;

  // last buffered segment belongs to an open frame
  output reg bd_mrx_delin_tail_open;
  input wire [BD_TIME_W-1:0] time_now;

  // frames that reached their first byte, with their start time and age
  output reg [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_s1;
  output reg [BD_MRX_STAMPS * BD_TIME_W-1:0] bd_mrx_delin_sof_time_s1;
  output reg [BD_MRX_STAMPS * BD_MRX_AGE_W-1:0] bd_mrx_delin_sof_age_s1;
  output reg [BD_MRX_STAMPS-1:0] bd_mrx_delin_sof_byp_s1;

  // messages, one a block
  output reg [BD_BLOCKS_PER_BEAT-1:0] bd_mrx_msg_valid;
  output reg [BD_BLOCKS_PER_BEAT * BD_MSG_W-1:0] bd_mrx_msg;

  // events
  output reg [BD_MRX_EV_MSG_W-1:0] bd_mrx_ev_msg_drop;
  output reg [BD_MRX_EV_MSG_W-1:0] bd_mrx_ev_empty_frame;
  output reg bd_mrx_ev_verdict_bad;

  localparam integer SW = BD_MRX_SE_W;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer SLOT_W = 5;
  localparam integer HC_W = BD_MRX_HALF_CNT_W;
  localparam [HC_W-1:0] MAX_HALVES = BD_MRX_MAX_HALVES[HC_W-1:0];

  // Classify every word of the beat on its own
  reg  [   WORDS-1:0] k_data;
  reg  [   WORDS-1:0] k_start;
  reg  [   WORDS-1:0] k_term;
  reg  [   WORDS-1:0] k_end;
  reg  [   WORDS-1:0] k_msg;
  reg  [ 3*WORDS-1:0] k_status;
  reg  [ 4*WORDS-1:0] k_bytes;
  reg  [64*WORDS-1:0] k_half;
  reg  [   3:0] cl_type;
  integer w;
  integer b;

  always @(*) begin
    k_data   = {WORDS{1'b0}};
    k_start  = {WORDS{1'b0}};
    k_term   = {WORDS{1'b0}};
    k_end    = {WORDS{1'b0}};
    k_msg    = {WORDS{1'b0}};
    k_status = {(3 * WORDS) {1'b0}};
    k_bytes  = {(4 * WORDS) {1'b0}};
    k_half   = bd_cdc_words;
    cl_type  = 4'd0;
    for (w = 0; w < WORDS; w = w + 1) begin
      cl_type = bd_cdc_words[64*w+:4];
      k_bytes[4*w+:4] = 4'd8;
      k_status[3*w+:3] = BD_ST_ERROR;
      if (!bd_cdc_ctrl[w]) begin
        k_data[w] = 1'b1;
      end else if (cl_type == BD_T_START) begin
        // A start inside a frame cuts it short, so the open frame ends as truncated
        k_start[w] = 1'b1;
        k_end[w] = 1'b1;
        k_status[3*w+:3] = BD_ST_LENGTH;
      end else if (cl_type >= BD_T_TERM0) begin
        k_term[w] = 1'b1;
        k_end[w] = 1'b1;
        k_status[3*w+:3] = BD_ST_OK;
        k_bytes[4*w+:4] = {1'b0, cl_type[2:0]};
        k_half[64*w+:64] = {8'd0, bd_cdc_words[64*w+8+:56]};
        for (b = 1; b < 8; b = b + 1) begin
          if (b >= cl_type[2:0]) k_half[64*w+8*b+:8] = 8'd0;
        end
      end else if (cl_type == BD_T_ABORT) begin
        k_end[w] = 1'b1;
        k_status[3*w+:3] = BD_ST_RETRY;
      end else if (cl_type == BD_T_MSG) begin
        k_msg[w] = 1'b1;
      end else if ((cl_type != BD_T_IDLE) && (cl_type != BD_T_SLOT)) begin
        k_end[w] = 1'b1;
      end
    end
  end

  // Register the classes with the beat
  reg                  valid_s1;
  reg                  first_s1;
  reg                  byp_s1;
  reg  [          3:0] poison_s1;
  reg  [         11:0] age_s1;
  reg  [         79:0] time_s1;
  reg  [   WORDS-1:0] data_s1;
  reg  [   WORDS-1:0] start_s1;
  reg  [   WORDS-1:0] term_s1;
  reg  [   WORDS-1:0] end_s1;
  reg  [   WORDS-1:0] msg_s1;
  reg  [ 3*WORDS-1:0] status_s1;
  reg  [ 4*WORDS-1:0] bytes_s1;
  reg  [64*WORDS-1:0] half_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      first_s1  <= 1'b0;
      byp_s1    <= 1'b0;
      poison_s1 <= 4'd0;
      data_s1   <= {WORDS{1'b0}};
      start_s1  <= {WORDS{1'b0}};
      term_s1   <= {WORDS{1'b0}};
      end_s1    <= {WORDS{1'b0}};
      msg_s1    <= {WORDS{1'b0}};
    end else begin
      valid_s1  <= bd_cdc_valid;
      first_s1  <= bd_cdc_first;
      byp_s1    <= bd_cdc_byp;
      poison_s1 <= bd_cdc_poison;
      data_s1   <= k_data;
      start_s1  <= k_start;
      term_s1   <= k_term;
      end_s1    <= k_end;
      msg_s1    <= k_msg;
    end
  end

  // Beat payload needs no reset
  always @(posedge clk) begin
    age_s1    <= bd_cdc_age;
    time_s1   <= time_now;
    status_s1 <= k_status;
    bytes_s1  <= k_bytes;
    half_s1   <= k_half;
  end

  // Verdicts wait here for the first beat of their codeword
  reg  [BD_MRX_VERDICT_DEPTH-1:0] verdict_q;
  reg  [                     2:0] verdict_fill;
  reg                             cw_bad;
  wire                            need = valid_s1 & byp_s1 & first_s1;
  wire                            q_empty = (verdict_fill == 3'd0);
  wire                            head_bad = q_empty ? bd_cdc_verdict_bad : verdict_q[0];
  wire                            bad_now = need ? head_bad : cw_bad;
  wire                            q_pop = need & ~q_empty;
  wire                            q_push = bd_cdc_verdict_valid & ~(need & q_empty);
  wire [                     3:0] poisoned = poison_s1 | {4{byp_s1 & bad_now}};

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
  reg               f_in;
  reg  [  HC_W-1:0] f_halves;
  reg  [       2:0] f_class;
  reg  [      11:0] f_seq;
  reg  [       1:0] f_replay;
  reg  [      79:0] f_time;
  reg  [       2:0] f_age;
  reg               f_byp;
  reg               pend;
  reg  [    SW-1:0] pend_seg;
  reg               tail_open;

  // Apply poison, which ends a frame and hides every other meaning of the word
  reg  [   WORDS-1:0] ev_start;
  reg  [   WORDS-1:0] ev_end;
  reg  [   WORDS-1:0] ev_half;
  reg  [ 3*WORDS-1:0] ev_status;
  always @(*) begin
    for (w = 0; w < WORDS; w = w + 1) begin
      ev_start[w] = valid_s1 & ~poisoned[w/4] & start_s1[w];
      ev_end[w] = valid_s1 & (poisoned[w/4] | end_s1[w]);
      ev_half[w] = valid_s1 & ~poisoned[w/4] & (data_s1[w] | (term_s1[w] & (bytes_s1[4*w+:4] != 4'd0)));
      ev_status[3*w+:3] = poisoned[w/4] ? BD_ST_POISON : status_s1[3*w+:3];
    end
  end

  // Run the narrow frame state over the words: in frame, halves since the frame start in this
  // beat, whether a start was seen, and the next half slot. Wide fields are picked afterwards.
  reg  [     WORDS:0] in_b;
  reg  [     WORDS:0] car_b;
  reg  [ 5*(WORDS+1)-1:0] fc_b;
  reg  [SLOT_W*(WORDS+1)-1:0] slot_b;
  reg  [   WORDS-1:0] half;
  reg  [   WORDS-1:0] ends;
  reg  [   WORDS-1:0] over;
  reg  [   WORDS-1:0] here_w;
  reg  [ HC_W*WORDS-1:0] hn_w;
  reg  [  SLOT_W-1:0] after;
  reg               over_seen;
  always @(*) begin
    in_b      = {(WORDS + 1) {1'b0}};
    car_b     = {(WORDS + 1) {1'b0}};
    fc_b      = {(5 * (WORDS + 1)) {1'b0}};
    slot_b    = {(SLOT_W * (WORDS + 1)) {1'b0}};
    half      = {WORDS{1'b0}};
    ends      = {WORDS{1'b0}};
    over      = {WORDS{1'b0}};
    here_w    = {WORDS{1'b0}};
    hn_w      = {(HC_W * WORDS) {1'b0}};
    after     = {SLOT_W{1'b0}};
    over_seen = 1'b0;
    in_b[0]   = f_in;
    car_b[0]  = 1'b1;
    slot_b[0+:SLOT_W] = {{(SLOT_W - 1) {1'b0}}, pend};
    for (w = 0; w < WORDS; w = w + 1) begin
      // Halves of this frame before the word
      hn_w[HC_W*w+:HC_W] = car_b[w] ? f_halves + {{(HC_W - 5) {1'b0}}, fc_b[5*w+:5]} :
          {{(HC_W - 5) {1'b0}}, fc_b[5*w+:5]};
      half[w] = in_b[w] & ev_half[w];
      // A frame past the maximum keeps its first byte over the limit and ends there
      over[w] = half[w] & ~over_seen & (hn_w[HC_W*w+:HC_W] >= MAX_HALVES);
      over_seen = over_seen | over[w];
      ends[w] = in_b[w] & (ev_end[w] | over[w]);
      here_w[w] = car_b[w] ? (pend | (fc_b[5*w+:5] != 5'd0) | half[w]) : 1'b1;
      after = slot_b[SLOT_W*w+:SLOT_W] + {{(SLOT_W - 1) {1'b0}}, half[w]};
      in_b[w+1] = ev_start[w] | (in_b[w] & ~ends[w]);
      car_b[w+1] = car_b[w] & ~ev_start[w];
      fc_b[5*(w+1)+:5] = ev_start[w] ? 5'd0 : fc_b[5*w+:5] + {4'd0, half[w]};
      slot_b[SLOT_W*(w+1)+:SLOT_W] = ends[w] ? after + {{(SLOT_W - 1) {1'b0}}, after[0]} : after;
    end
  end

  // Place the halves and mark starts and ends
  reg  [SW*BD_MRX_BEAT_SEGS-1:0] seg_c;
  reg  [                    3:0] count_c;
  reg                            patch_c;
  reg  [                    2:0] patch_status_c;
  reg  [                    1:0] sof_c;
  reg  [                  159:0] sof_time_c;
  reg  [                    5:0] sof_age_c;
  reg  [                    1:0] sof_byp_c;
  reg  [                    2:0] empty_c;
  reg  [                    1:0] nsof;
  reg  [                    2:0] fr_class;
  reg  [                   11:0] fr_seq;
  reg  [                    1:0] fr_replay;
  reg  [                   79:0] fr_time;
  reg  [                    2:0] fr_age;
  reg                            fr_byp;
  reg  [                    3:0] seg;
  reg                            par;
  reg  [                    3:0] last;
  reg  [                    3:0] hbytes;
  reg  [                   63:0] hdata;
  reg  [                    2:0] status;
  reg  [               HC_W-1:0] hn_total;
  reg  [             SLOT_W-1:0] after_end;
  always @(*) begin
    seg_c          = {(SW * BD_MRX_BEAT_SEGS) {1'b0}};
    count_c        = slot_b[SLOT_W*WORDS+1+:4];
    patch_c        = 1'b0;
    patch_status_c = BD_ST_OK;
    sof_c          = 2'd0;
    sof_time_c     = 160'd0;
    sof_age_c      = 6'd0;
    sof_byp_c      = 2'd0;
    empty_c        = 3'd0;
    nsof           = 2'd0;
    fr_class       = f_class;
    fr_seq         = f_seq;
    fr_replay      = f_replay;
    fr_time        = f_time;
    fr_age         = f_age;
    fr_byp         = f_byp;
    seg            = 4'd0;
    par            = 1'b0;
    last           = 4'd0;
    hbytes         = 4'd0;
    hdata          = 64'd0;
    status         = BD_ST_OK;
    hn_total       = {HC_W{1'b0}};
    after_end      = {SLOT_W{1'b0}};
    if (pend) seg_c[0+:SW] = pend_seg;
    for (w = 0; w < WORDS; w = w + 1) begin
      seg    = slot_b[SLOT_W*w+1+:4];
      par    = slot_b[SLOT_W*w];
      hbytes = over[w] ? 4'd1 : bytes_s1[4*w+:4];
      hdata  = half_s1[64*w+:64];
      if (over[w]) hdata[63:8] = 56'd0;

      // Put the half in its slot, the first half of a frame with the frame fields
      if (half[w]) begin
        seg_c[SW*seg+64*par+:64] = hdata;
        seg_c[SW*seg+BD_MRX_SE_EMPTY+:4] = par ? (4'd8 - hbytes) : (4'd0 - hbytes);
        if (hn_w[HC_W*w+:HC_W] == {HC_W{1'b0}}) begin
          seg_c[SW*seg+BD_MRX_SE_SOP] = 1'b1;
          seg_c[SW*seg+BD_MRX_SE_CLASS+:3] = fr_class;
          seg_c[SW*seg+BD_MRX_SE_SEQ+:12] = fr_seq;
          seg_c[SW*seg+BD_MRX_SE_REPLAY+:2] = fr_replay;
          if (nsof != 2'd2) begin
            seg_c[SW*seg+BD_MRX_SE_TS] = 1'b1;
            sof_c[nsof[0]] = 1'b1;
            sof_time_c[80*nsof[0]+:80] = fr_time;
            sof_age_c[3*nsof[0]+:3] = fr_age;
            sof_byp_c[nsof[0]] = fr_byp;
            nsof = nsof + 2'd1;
          end
        end
      end

      // Close the frame on the segment of its last half
      if (ends[w]) begin
        hn_total = hn_w[HC_W*w+:HC_W] + {{(HC_W - 1) {1'b0}}, half[w]};
        status = over[w] ? BD_ST_LENGTH : ev_status[3*w+:3];
        // Only the last half of a frame can be short of eight bytes
        if ((status == BD_ST_OK) && ((hn_total < BD_MRX_MIN_HALVES) ||
                                     ((hn_total == BD_MRX_MIN_HALVES) && half[w] &&
                                      (hbytes != 4'd8))))
          status = BD_ST_LENGTH;
        after_end = slot_b[SLOT_W*w+:SLOT_W] + {{(SLOT_W - 1) {1'b0}}, half[w]};
        last = after_end[0] ? after_end[SLOT_W-1:1] : after_end[SLOT_W-1:1] - 4'd1;
        if (hn_total == {HC_W{1'b0}}) begin
          empty_c = empty_c + 3'd1;
        end else if (here_w[w]) begin
          seg_c[SW*last+BD_MRX_SE_EOP] = 1'b1;
          seg_c[SW*last+BD_MRX_SE_STATUS+:3] = status;
        end else begin
          patch_c = 1'b1;
          patch_status_c = status;
        end
      end

      // Take the fields of a new frame
      if (ev_start[w]) begin
        fr_class  = half_s1[64*w+BD_ST_CLASS_LSB+:3];
        fr_seq    = half_s1[64*w+BD_ST_SEQ_LSB+:12];
        fr_replay = half_s1[64*w+BD_ST_REPLAY_LSB+:2];
        fr_time   = time_s1;
        fr_age    = age_s1[3*(w/4)+:3];
        fr_byp    = byp_s1;
      end
    end
  end

  // Take the first message of each block, and count the others as dropped. Messages leave from
  // the classified beat without another register, so they keep the latency of one cycle.
  always @(*) begin
    bd_mrx_msg_valid   = 4'd0;
    bd_mrx_msg         = 192'd0;
    bd_mrx_ev_msg_drop = 3'd0;
    for (w = 0; w < WORDS; w = w + 1) begin
      if (valid_s1 && !poisoned[w/4] && msg_s1[w]) begin
        if (bd_mrx_msg_valid[w/4]) begin
          bd_mrx_ev_msg_drop = bd_mrx_ev_msg_drop + 3'd1;
        end else begin
          bd_mrx_msg_valid[w/4] = 1'b1;
          bd_mrx_msg[48*(w/4)+:48] = half_s1[64*w+8+:48];
        end
      end
    end
  end

  // Hand the segments to the buffer
  wire [SLOT_W-1:0] slot_end = slot_b[SLOT_W*WORDS+:SLOT_W];
  wire              in_end = in_b[WORDS];
  wire              car_end = car_b[WORDS];
  wire [       4:0] fc_end = fc_b[5*WORDS+:5];
  wire              here_end = (car_end & pend) | (fc_end != 5'd0);
  always @(*) begin
    bd_mrx_delin_seg          = seg_c;
    bd_mrx_delin_count        = count_c;
    bd_mrx_delin_patch        = patch_c;
    bd_mrx_delin_patch_status = patch_status_c;
    if (count_c != 4'd0) bd_mrx_delin_tail_open = in_end & ~slot_end[0] & here_end;
    else bd_mrx_delin_tail_open = tail_open & ~patch_c;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in                     <= 1'b0;
      f_halves                 <= {HC_W{1'b0}};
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
      bd_mrx_ev_empty_frame    <= 3'd0;
      bd_mrx_ev_verdict_bad    <= 1'b0;
    end else begin
      f_in                     <= in_end;
      f_halves                 <= car_end ? f_halves + {{(HC_W - 5) {1'b0}}, fc_end} :
          {{(HC_W - 5) {1'b0}}, fc_end};
      f_class                  <= fr_class;
      f_seq                    <= fr_seq;
      f_replay                 <= fr_replay;
      f_time                   <= fr_time;
      f_age                    <= fr_age;
      f_byp                    <= fr_byp;
      pend                     <= in_end & slot_end[0];
      tail_open                <= bd_mrx_delin_tail_open;
      bd_mrx_delin_sof_s1      <= sof_c;
      bd_mrx_delin_sof_time_s1 <= sof_time_c;
      bd_mrx_delin_sof_age_s1  <= sof_age_c;
      bd_mrx_delin_sof_byp_s1  <= sof_byp_c;
      bd_mrx_ev_empty_frame    <= empty_c;
      bd_mrx_ev_verdict_bad    <= need & head_bad;
    end
  end

  // Payload registers need no reset
  always @(posedge clk) begin
    if (in_end & slot_end[0]) pend_seg <= seg_c[SW*slot_end[SLOT_W-1:1]+:SW];
  end

endmodule
