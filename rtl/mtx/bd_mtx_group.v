// MAC transmit word groups

module bd_mtx_group (
    input  wire          clk,
    input  wire          rst_n,
    // segment beat from the input stage
    input  wire          bd_mtx_in_valid_s1,
    input  wire [1023:0] bd_mtx_in_data_s1,
    input  wire [   7:0] bd_mtx_in_use_s1,
    input  wire [   7:0] bd_mtx_in_sop_s1,
    input  wire [   7:0] bd_mtx_in_end_s1,
    input  wire [  15:0] bd_mtx_in_kind_s1,
    input  wire [  39:0] bd_mtx_in_bytes_s1,
    input  wire [   7:0] bd_mtx_in_short_s1,
    input  wire [  15:0] bd_mtx_in_k_s1,
    input  wire [ 111:0] bd_mtx_in_len_s1,
    input  wire [  23:0] bd_mtx_in_class_s1,
    input  wire [  95:0] bd_mtx_in_seq_s1,
    input  wire [  15:0] bd_mtx_in_replay_s1,
    input  wire [   7:0] bd_mtx_in_ts_s1,
    input  wire [ 127:0] bd_mtx_in_tag_s1,
    input  wire [   7:0] bd_mtx_in_ev_err_s1,
    input  wire [   7:0] bd_mtx_in_ev_over_s1,
    input  wire [   7:0] bd_mtx_in_ev_drop_s1,
    input  wire [   7:0] bd_mtx_in_ev_abort_s1,
    // marker debt
    input  wire          bd_lane_mk_debt,
    // words in this stage, for admission
    output reg  [   5:0] bd_mtx_group_count,
    // groups
    output reg           bd_mtx_group_valid_s2,
    output reg  [6719:0] bd_mtx_group_word_s2,
    output reg  [  31:0] bd_mtx_group_cnt_s2,
    output reg  [  47:0] bd_mtx_group_off_s2,
    output reg  [   5:0] bd_mtx_group_total_s2,
    // FCS fix-ups, two frame ends a beat
    output reg  [   1:0] bd_mtx_group_fix_valid_s2,
    output reg  [   5:0] bd_mtx_group_fix_seg_s2,
    output reg  [   9:0] bd_mtx_group_fix_sel_s2,
    output reg  [  11:0] bd_mtx_group_fix_word_s2,
    output reg  [   5:0] bd_mtx_group_fix_byte_s2,
    // time stamp tags in start order
    output reg  [   1:0] bd_mtx_group_tag_push,
    output reg  [  35:0] bd_mtx_group_tag,
    // statistics events
    output reg  [   1:0] bd_mtx_ev_frames,
    output reg  [  14:0] bd_mtx_ev_bytes,
    output reg  [   1:0] bd_mtx_ev_err,
    output reg  [   1:0] bd_mtx_ev_oversize,
    output reg  [   1:0] bd_mtx_ev_drop,
    output reg  [   1:0] bd_mtx_ev_abort,
    output reg  [  13:0] bd_mtx_ev_bins,
    output reg  [   4:0] bd_mtx_ev_debt_paid
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mtx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer GW = BD_MTX_IW * BD_MTX_GROUP_MAX;

  // Deficit idle count and marker debt
  reg     [              2:0] dic;
  reg     [BD_MTX_DEBT_W-1:0] debt;

  reg     [              2:0] dic_n;
  reg     [BD_MTX_DEBT_W-1:0] debt_n;
  reg     [         GW*8-1:0] word_c;
  reg     [             31:0] cnt_c;
  reg     [             47:0] off_c;
  reg     [              5:0] total_c;
  reg     [              1:0] fix_valid_c;
  reg     [              5:0] fix_seg_c;
  reg     [              9:0] fix_sel_c;
  reg     [             11:0] fix_word_c;
  reg     [              5:0] fix_byte_c;
  reg     [              1:0] tag_push_c;
  reg     [             35:0] tag_c;
  reg     [              1:0] ev_frames_c;
  reg     [             14:0] ev_bytes_c;
  reg     [              1:0] ev_err_c;
  reg     [              1:0] ev_over_c;
  reg     [              1:0] ev_drop_c;
  reg     [              1:0] ev_abort_c;
  reg     [             13:0] ev_bins_c;
  reg     [              4:0] paid_c;

  reg     [              3:0] pos;
  reg     [              3:0] nd;
  reg     [              2:0] nbytes;
  reg     [              4:0] dsum;
  reg     [              1:0] idles;
  reg     [              1:0] del;
  reg     [              1:0] slot;
  reg     [              1:0] tslot;
  reg     [              5:0] fpos;
  reg     [              4:0] mbytes;
  reg     [              1:0] kidx;
  reg     [ BD_MTX_LEN_W-1:0] flen;
  reg     [              2:0] bin;
  reg     [             63:0] word0;
  reg     [             63:0] word1;
  reg     [             63:0] tail;
  reg     [             47:0] start_bits;
  reg     [              2:0] cls;
  integer                     s;
  integer                     j;

  // Place one internal word in a group
  task automatic put_word;
    input integer seg;
    input [3:0] at;
    input [63:0] data;
    input ctrl;
    input [3:0] wtype;
    input ts;
    begin
      word_c[GW*seg+BD_MTX_IW*at+:BD_MTX_IW] = {ts, wtype, ctrl, data};
    end
  endtask

  always @(*) begin
    dic_n       = dic;
    debt_n      = debt;
    word_c      = {(GW * 8) {1'b0}};
    cnt_c       = 32'd0;
    off_c       = 48'd0;
    total_c     = 6'd0;
    fix_valid_c = 2'd0;
    fix_seg_c   = 6'd0;
    fix_sel_c   = 10'd0;
    fix_word_c  = 12'd0;
    fix_byte_c  = 6'd0;
    tag_push_c  = 2'd0;
    tag_c       = 36'd0;
    ev_frames_c = 2'd0;
    ev_bytes_c  = 15'd0;
    ev_err_c    = 2'd0;
    ev_over_c   = 2'd0;
    ev_drop_c   = 2'd0;
    ev_abort_c  = 2'd0;
    ev_bins_c   = 14'd0;
    paid_c      = 5'd0;
    slot        = 2'd0;
    tslot       = 2'd0;
    pos         = 4'd0;
    nd          = 4'd0;
    nbytes      = 3'd0;
    dsum        = 5'd0;
    idles       = 2'd0;
    del         = 2'd0;
    fpos        = 6'd0;
    mbytes      = 5'd0;
    kidx        = 2'd0;
    flen        = {BD_MTX_LEN_W{1'b0}};
    bin         = 3'd0;
    word0       = 64'd0;
    word1       = 64'd0;
    tail        = 64'd0;
    start_bits  = 48'd0;
    cls         = 3'd0;
    for (s = 0; s < BD_MTX_SEGS; s = s + 1) begin
      pos    = 4'd0;
      word0  = bd_mtx_in_data_s1[BD_MTX_SEG_W*s+:64];
      word1  = bd_mtx_in_data_s1[BD_MTX_SEG_W*s+64+:64];
      mbytes = bd_mtx_in_bytes_s1[5*s+:5];
      kidx   = bd_mtx_in_k_s1[2*s+:2];
      flen   = bd_mtx_in_len_s1[BD_MTX_LEN_W*s+:BD_MTX_LEN_W];
      if (bd_mtx_in_valid_s1 & bd_mtx_in_use_s1[s]) begin
        // Start word
        if (bd_mtx_in_sop_s1[s]) begin
          cls = bd_mtx_in_class_s1[3*s+:3];
          start_bits = {31'd0, bd_mtx_in_replay_s1[2*s+:2], cls, bd_mtx_in_seq_s1[12*s+:12]};
          put_word(s, pos, {8'd0, bd_mtx_check(start_bits), start_bits}, 1'b1, BD_T_START,
                   bd_mtx_in_ts_s1[s]);
          pos = pos + 4'd1;
          if (bd_mtx_in_ts_s1[s]) begin
            tag_push_c[tslot[0]] = 1'b1;
            tag_c[18*tslot[0]+:18] = {bd_mtx_in_replay_s1[2*s+:2], bd_mtx_in_tag_s1[16*s+:16]};
            tslot = tslot + 2'd1;
          end
        end
        if (!bd_mtx_in_end_s1[s]) begin
          // Middle segment
          put_word(s, pos, word0, 1'b0, 4'd0, 1'b0);
          put_word(s, pos + 4'd1, word1, 1'b0, 4'd0, 1'b0);
          pos = pos + 4'd2;
        end else begin
          // Tail words with room for pad and FCS
          if (bd_mtx_in_short_s1[s]) begin
            nd = 4'd8 - {1'b0, kidx, 1'b0};
            nbytes = 3'd0;
            fpos = 6'd60 - {kidx, 4'd0};
          end else begin
            nd = {1'b0, mbytes[4:3]} + {3'd0, (mbytes[2:0] >= 3'd4)};
            nbytes = mbytes[2:0] + 3'd4;
            fpos = {1'b0, mbytes};
          end
          for (j = 0; j < 8; j = j + 1) begin
            if (j < nd) begin
              put_word(s, pos, (j == 0) ? word0 : ((j == 1) ? word1 : 64'd0), 1'b0, 4'd0, 1'b0);
              pos = pos + 4'd1;
            end
          end
          tail = (nd == 4'd0) ? word0 : ((nd == 4'd1) ? word1 : 64'd0);
          case (bd_mtx_in_kind_s1[2*s+:2])
            BD_MTX_END_TERM: put_word(s, pos, tail, 1'b1, BD_T_TERM0 + {1'b0, nbytes}, 1'b0);
            BD_MTX_END_ABORT: put_word(s, pos, 64'd0, 1'b1, BD_T_ABORT, 1'b0);
            default: put_word(s, pos, 64'd0, 1'b1, BD_T_ERROR, 1'b0);
          endcase
          pos = pos + 4'd1;

          // FCS fix-up for a good end
          if (bd_mtx_in_kind_s1[2*s+:2] == BD_MTX_END_TERM) begin
            fix_valid_c[slot[0]] = 1'b1;
            fix_seg_c[3*slot+:3] = s[2:0];
            if (bd_mtx_in_short_s1[s])
              fix_sel_c[5*slot+:5] = (kidx == 2'd3) ? 5'd4 : (5'd16 + {3'd0, kidx});
            else fix_sel_c[5*slot+:5] = 5'd16 - mbytes;
            fix_word_c[6*slot+:6] = {2'd0, pos - 4'd1 - nd} + {3'd0, fpos[5:3]};
            fix_byte_c[3*slot+:3] = fpos[2:0];
            ev_frames_c = ev_frames_c + 2'd1;
            if (flen < 14'd60) flen = 14'd60;
            flen = flen + 14'd4;
            ev_bytes_c = ev_bytes_c + {1'b0, flen};
            if (flen == 14'd64) bin = 3'd0;
            else if (flen < 14'd128) bin = 3'd1;
            else if (flen < 14'd256) bin = 3'd2;
            else if (flen < 14'd512) bin = 3'd3;
            else if (flen < 14'd1024) bin = 3'd4;
            else if (flen < 14'd1519) bin = 3'd5;
            else bin = 3'd6;
            ev_bins_c[2*bin+:2] = ev_bins_c[2*bin+:2] + 2'd1;
          end
          if (bd_mtx_in_ev_err_s1[s]) ev_err_c = ev_err_c + 2'd1;
          if (bd_mtx_in_ev_over_s1[s]) ev_over_c = ev_over_c + 2'd1;
          if (bd_mtx_in_ev_abort_s1[s]) ev_abort_c = ev_abort_c + 2'd1;

          // Deficit idle count, less marker debt
          dsum = {2'd0, dic_n} + 5'd4 + {2'd0, nbytes};
          dic_n = dsum[2:0];
          idles = dsum[4:3];
          del = (debt_n >= {5'd0, idles}) ? idles : debt_n[1:0];
          debt_n = debt_n - {5'd0, del};
          paid_c = paid_c + {3'd0, del};
          idles = idles - del;
          if (idles != 2'd0) begin
            put_word(s, pos, 64'd0, 1'b1, BD_T_IDLE, 1'b0);
            pos = pos + 4'd1;
          end
          if (idles == 2'd2) begin
            put_word(s, pos, 64'd0, 1'b1, BD_T_IDLE, 1'b0);
            pos = pos + 4'd1;
          end
          slot = slot + 2'd1;
        end
      end
      if (bd_mtx_in_valid_s1 & bd_mtx_in_ev_drop_s1[s]) ev_drop_c = ev_drop_c + 2'd1;
      cnt_c[4*s+:4] = pos;
      off_c[6*s+:6] = total_c;
      total_c = total_c + {2'd0, pos};
    end
    if (bd_lane_mk_debt) begin
      if (debt_n > BD_MTX_DEBT_MAX - BD_MTX_DEBT_STEP) debt_n = BD_MTX_DEBT_MAX;
      else debt_n = debt_n + BD_MTX_DEBT_STEP;
    end
    for (s = 0; s < 2; s = s + 1) begin
      fix_word_c[6*s+:6] = fix_word_c[6*s+:6] + off_c[6*fix_seg_c[3*s+:3]+:6];
    end
    bd_mtx_group_count = total_c;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dic                       <= 3'd0;
      debt                      <= {BD_MTX_DEBT_W{1'b0}};
      bd_mtx_group_valid_s2     <= 1'b0;
      bd_mtx_group_cnt_s2       <= 32'd0;
      bd_mtx_group_off_s2       <= 48'd0;
      bd_mtx_group_total_s2     <= 6'd0;
      bd_mtx_group_fix_valid_s2 <= 2'd0;
      bd_mtx_group_fix_seg_s2   <= 6'd0;
      bd_mtx_group_fix_sel_s2   <= 10'd0;
      bd_mtx_group_fix_word_s2  <= 12'd0;
      bd_mtx_group_fix_byte_s2  <= 6'd0;
      bd_mtx_group_tag_push     <= 2'd0;
      bd_mtx_group_tag          <= 36'd0;
      bd_mtx_ev_frames          <= 2'd0;
      bd_mtx_ev_bytes           <= 15'd0;
      bd_mtx_ev_err             <= 2'd0;
      bd_mtx_ev_oversize        <= 2'd0;
      bd_mtx_ev_drop            <= 2'd0;
      bd_mtx_ev_abort           <= 2'd0;
      bd_mtx_ev_bins            <= 14'd0;
      bd_mtx_ev_debt_paid       <= 5'd0;
    end else begin
      dic                       <= dic_n;
      debt                      <= debt_n;
      bd_mtx_group_valid_s2     <= bd_mtx_in_valid_s1;
      bd_mtx_group_cnt_s2       <= cnt_c;
      bd_mtx_group_off_s2       <= off_c;
      bd_mtx_group_total_s2     <= total_c;
      bd_mtx_group_fix_valid_s2 <= fix_valid_c;
      bd_mtx_group_fix_seg_s2   <= fix_seg_c;
      bd_mtx_group_fix_sel_s2   <= fix_sel_c;
      bd_mtx_group_fix_word_s2  <= fix_word_c;
      bd_mtx_group_fix_byte_s2  <= fix_byte_c;
      bd_mtx_group_tag_push     <= tag_push_c;
      bd_mtx_group_tag          <= tag_c;
      bd_mtx_ev_frames          <= ev_frames_c;
      bd_mtx_ev_bytes           <= ev_bytes_c;
      bd_mtx_ev_err             <= ev_err_c;
      bd_mtx_ev_oversize        <= ev_over_c;
      bd_mtx_ev_drop            <= ev_drop_c;
      bd_mtx_ev_abort           <= ev_abort_c;
      bd_mtx_ev_bins            <= ev_bins_c;
      bd_mtx_ev_debt_paid       <= paid_c;
    end
  end

  // Group words need no reset
  always @(posedge clk) begin
    bd_mtx_group_word_s2 <= word_c;
  end

endmodule
