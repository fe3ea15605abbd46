// Beat crossing FIFO

module bd_cdc_data (
    clk_rx,
    rst_rx_n,
    rst_rx_cross_n,
    wr_run,
    bd_pcs_rx_words,
    bd_pcs_rx_ctrl,
    bd_pcs_rx_poison,
    bd_pcs_rx_valid,
    bd_pcs_rx_first,
    bd_pcs_rx_byp,
    bd_pcs_rx_idle,
    bd_pcs_rx_age,
    ovf_rx,
    bd_cdc_ev_delete,
    clk_core,
    rst_core_n,
    rst_core_cross_n,
    rd_run,
    bd_cdc_words,
    bd_cdc_ctrl,
    bd_cdc_poison,
    bd_cdc_valid,
    bd_cdc_first,
    bd_cdc_byp,
    bd_cdc_age,
    bd_cdc_unf,
    bd_cdc_ev_insert
);

  // Shared tables carry more constants than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "bd_defs.vh"
  `include "bd_cdc.vh"
  `include "bd_mrx.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = BD_CDC_AW;
  localparam integer BLOCKS = BD_BLOCKS_PER_BEAT;
  localparam integer WORDS = BD_WORDS_PER_BEAT;
  localparam integer TYPE_W = 4;
  localparam integer DATA_W = BD_WORDS_W / BLOCKS;
  localparam integer CTRL_W = WORDS / BLOCKS;
  localparam integer AGE_W = BD_MRX_AGE_W;
  localparam integer BLK_W = DATA_W + CTRL_W + 1 + AGE_W;
  localparam integer SIDE_W = 3;
  localparam integer STALL_W = BD_CDC_STALL_W;
  localparam [BD_WORD_W-1:0] ERROR_WORD = {{(BD_WORD_W - TYPE_W) {1'b0}}, BD_T_ERROR};

  // Frame delimiters of a beat
  localparam [1:0] DELIM_NONE = 2'b00;
  localparam [1:0] DELIM_START = 2'b01;
  localparam [1:0] DELIM_END = 2'b10;

  input wire clk_rx;
  input wire rst_rx_n;
  input wire rst_rx_cross_n;
  input wire wr_run;

  // decoded beat in the recovered clock
  input wire [BD_WORDS_W-1:0] bd_pcs_rx_words;
  input wire [WORDS-1:0] bd_pcs_rx_ctrl;
  input wire [BLOCKS-1:0] bd_pcs_rx_poison;
  input wire bd_pcs_rx_valid;
  input wire bd_pcs_rx_first;
  input wire bd_pcs_rx_byp;
  input wire bd_pcs_rx_idle;
  input wire [BLOCKS*AGE_W-1:0] bd_pcs_rx_age;
  output reg ovf_rx;
  output reg bd_cdc_ev_delete;

  // beat in the core clock
  input wire clk_core;
  input wire rst_core_n;
  input wire rst_core_cross_n;
  input wire rd_run;
  output reg [BD_WORDS_W-1:0] bd_cdc_words;
  output reg [WORDS-1:0] bd_cdc_ctrl;
  output reg [BLOCKS-1:0] bd_cdc_poison;
  output reg bd_cdc_valid;
  output reg bd_cdc_first;
  output reg bd_cdc_byp;
  output reg [BLOCKS*AGE_W-1:0] bd_cdc_age;
  output reg bd_cdc_unf;
  output reg bd_cdc_ev_insert;

  // Find the last frame delimiter of a beat
  function automatic [1:0] delimit;
    input [BD_WORDS_W-1:0] words;
    input [WORDS-1:0] ctrl;
    reg [TYPE_W-1:0] kind;
    integer w;
    begin
      delimit = DELIM_NONE;
      for (w = 0; w < WORDS; w = w + 1) begin
        kind = words[BD_WORD_W*w+:TYPE_W];
        if (ctrl[w]) begin
          if (kind == BD_T_START) delimit = DELIM_START;
          else if (kind == BD_T_ERROR || kind == BD_T_ABORT || kind >= BD_T_TERM0)
            delimit = DELIM_END;
        end
      end
    end
  endfunction

  // Pointer pair
  wire [AW-1:0] wr_addr;
  wire wr_full;
  wire [AW:0] wr_level;
  wire [AW-1:0] rd_addr;
  wire [AW:0] rd_fill;
  wire wr_en;
  wire rd_pop;

  bd_cdc_ptr #(
      .AW(AW)
  ) u_ptr (
      .wr_clk  (clk_rx),
      .wr_rst_n(rst_rx_cross_n),
      .wr_inc  (wr_en),
      .wr_addr (wr_addr),
      .wr_full (wr_full),
      .wr_level(wr_level),
      .rd_clk  (clk_core),
      .rd_rst_n(rst_core_cross_n),
      .rd_inc  (rd_pop),
      .rd_addr (rd_addr),
      .rd_fill (rd_fill)
  );

  // Delete idle beats between frames while the fill is above its window
  reg wr_frame;
  reg drop_mark;
  wire [1:0] in_delim = delimit(bd_pcs_rx_words, bd_pcs_rx_ctrl);
  wire wr_beat = wr_run && bd_pcs_rx_valid;
  wire wr_delete = wr_beat && bd_pcs_rx_idle && !wr_frame && (wr_level >= BD_CDC_HIGH[AW:0]);

  assign wr_en = wr_beat && !wr_delete && !wr_full;

  always @(posedge clk_rx or negedge rst_rx_n) begin
    if (!rst_rx_n) begin
      wr_frame <= 1'b0;
      drop_mark <= 1'b0;
      ovf_rx <= 1'b0;
      bd_cdc_ev_delete <= 1'b0;
    end else begin
      bd_cdc_ev_delete <= wr_delete;
      if (!wr_run) wr_frame <= 1'b0;
      else if (bd_pcs_rx_valid && in_delim[0]) wr_frame <= 1'b1;
      else if (bd_pcs_rx_valid && in_delim[1]) wr_frame <= 1'b0;

      // Mark the beat after a drop
      if (!wr_run) begin
        drop_mark <= 1'b0;
      end else if (wr_beat && !wr_delete && wr_full) begin
        drop_mark <= 1'b1;
        ovf_rx <= 1'b1;
      end else if (wr_en) begin
        drop_mark <= 1'b0;
      end
    end
  end

  // Block arrays, one per block position
  reg [ BLK_W-1:0] mem0[0:BD_CDC_DEPTH-1];
  reg [ BLK_W-1:0] mem1[0:BD_CDC_DEPTH-1];
  reg [ BLK_W-1:0] mem2[0:BD_CDC_DEPTH-1];
  reg [ BLK_W-1:0] mem3[0:BD_CDC_DEPTH-1];
  reg [SIDE_W-1:0] side[0:BD_CDC_DEPTH-1];

  function automatic [BLK_W-1:0] pack_block;
    input integer q;
    begin
      pack_block = {
        bd_pcs_rx_age[AGE_W*q+:AGE_W],
        bd_pcs_rx_poison[q],
        bd_pcs_rx_ctrl[CTRL_W*q+:CTRL_W],
        bd_pcs_rx_words[DATA_W*q+:DATA_W]
      };
    end
  endfunction

  // Write the slot at the write pointer in every cycle with room. The slot stays outside
  // the reader's window until the pointer moves, so a deleted beat or a cycle without a
  // beat is overwritten by the next beat. The enable of every entry then depends only on
  // the pointers, not on the late inputs.
  wire wr_store = !wr_full;

  always @(posedge clk_rx) begin
    if (wr_store) begin
      mem0[wr_addr] <= pack_block(0);
      mem1[wr_addr] <= pack_block(1);
      mem2[wr_addr] <= pack_block(2);
      mem3[wr_addr] <= pack_block(3);
      side[wr_addr] <= {drop_mark, bd_pcs_rx_byp, bd_pcs_rx_first};
    end
  end

  // Unpack the head beat
  wire [BLK_W*BLOCKS-1:0] head = {mem3[rd_addr], mem2[rd_addr], mem1[rd_addr], mem0[rd_addr]};
  wire [SIDE_W-1:0] head_side = side[rd_addr];
  reg [BD_WORDS_W-1:0] head_words;
  reg [WORDS-1:0] head_ctrl;
  reg [BLOCKS-1:0] head_poison;
  reg [BLOCKS*AGE_W-1:0] head_age;
  integer q;

  always @(*) begin
    for (q = 0; q < BLOCKS; q = q + 1) begin
      head_words[DATA_W*q+:DATA_W] = head[BLK_W*q+:DATA_W];
      head_ctrl[CTRL_W*q+:CTRL_W] = head[BLK_W*q+DATA_W+:CTRL_W];
      head_poison[q] = head[BLK_W*q+DATA_W+CTRL_W];
      head_age[AGE_W*q+:AGE_W] = head[BLK_W*q+DATA_W+CTRL_W+1+:AGE_W];
    end
  end

  wire [1:0] head_delim = delimit(head_words, head_ctrl);

  // Read control. A frame cut by a reset ends with plain ERROR words, which the MAC gives
  // status 5 as the link drop asks. A dropped beat or a stall poisons the frame instead, so
  // that retry sends it again.
  reg in_frame;
  reg mark_done;
  reg [STALL_W-1:0] stall;
  wire take = rd_run && (rd_fill >= BD_CDC_TARGET[AW:0]);
  wire do_mark = take && head_side[2] && !mark_done;
  wire do_stall = rd_run && in_frame && !take && (stall == BD_CDC_STALL_LIMIT[STALL_W-1:0] - 1'b1);
  wire do_drop = !rd_run && in_frame;
  wire do_error = do_mark || do_stall || do_drop;
  wire do_pass = take && !do_mark;

  assign rd_pop = do_pass;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      in_frame <= 1'b0;
      mark_done <= 1'b0;
      stall <= {STALL_W{1'b0}};
      bd_cdc_valid <= 1'b0;
      bd_cdc_ctrl <= {WORDS{1'b0}};
      bd_cdc_poison <= {BLOCKS{1'b0}};
      bd_cdc_first <= 1'b0;
      bd_cdc_byp <= 1'b0;
      bd_cdc_age <= {(BLOCKS * AGE_W) {1'b0}};
      bd_cdc_unf <= 1'b0;
      bd_cdc_ev_insert <= 1'b0;
    end else begin
      mark_done <= do_mark;

      // Report a cycle without a beat between frames, which the MAC sees as an inserted idle beat
      bd_cdc_ev_insert <= rd_run && !in_frame && !take;

      // Count stalled cycles inside a frame
      if (!rd_run || !in_frame || take) stall <= {STALL_W{1'b0}};
      else if (!do_stall) stall <= stall + 1'b1;

      // Close a frame with an error beat, or pass the head on
      bd_cdc_valid <= do_error || do_pass;
      if (do_stall) bd_cdc_unf <= 1'b1;
      if (do_error) begin
        in_frame <= 1'b0;
        bd_cdc_ctrl <= {WORDS{1'b1}};
        bd_cdc_poison <= {BLOCKS{!do_drop}};
        bd_cdc_first <= 1'b0;
        bd_cdc_byp <= 1'b0;
        bd_cdc_age <= {(BLOCKS * AGE_W) {1'b0}};
      end else if (do_pass) begin
        if (head_delim[0]) in_frame <= 1'b1;
        else if (head_delim[1]) in_frame <= 1'b0;
        bd_cdc_ctrl <= head_ctrl;
        bd_cdc_poison <= head_poison;
        bd_cdc_first <= head_side[0];
        bd_cdc_byp <= head_side[1];
        bd_cdc_age <= head_age;
      end
    end
  end

  always @(posedge clk_core) begin
    if (do_error) bd_cdc_words <= {WORDS{ERROR_WORD}};
    else if (do_pass) bd_cdc_words <= head_words;
  end

endmodule
