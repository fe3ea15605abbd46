// MAC receive segment buffer and beat former

module bd_mrx_fifo (
    clk,
    rst_n,
    bd_mrx_delin_seg,
    bd_mrx_delin_count,
    bd_mrx_delin_patch,
    bd_mrx_delin_patch_status,
    bd_mrx_delin_tail_open,
    bd_mrx_fifo_valid_s2,
    bd_mrx_fifo_seg_s2,
    bd_mrx_ev_overflow
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SW = BD_MRX_SE_W;
  localparam integer COUNT_W = 4;
  localparam integer STATUS_W = 3;

  input wire clk;
  input wire rst_n;

  // segments from delineation
  input wire [SW*BD_MRX_BEAT_SEGS-1:0] bd_mrx_delin_seg;
  input wire [COUNT_W-1:0] bd_mrx_delin_count;
  input wire bd_mrx_delin_patch;
  input wire [STATUS_W-1:0] bd_mrx_delin_patch_status;
  input wire bd_mrx_delin_tail_open;

  // beat of segments
  output reg bd_mrx_fifo_valid_s2;
  output reg [SW*BD_MRX_SEGS-1:0] bd_mrx_fifo_seg_s2;
  output reg bd_mrx_ev_overflow;

  wire [SW*BD_MRX_FIFO_DEPTH-1:0] mem_flat;
  reg [BD_MRX_FIFO_AW-1:0] wr_ptr;
  reg [BD_MRX_FIFO_AW-1:0] rd_ptr;
  reg [BD_MRX_FIFO_AW:0] fill;
  reg tail_open;

  // Take whole frames, or eight segments, with at most two starts and two ends.
  // The last segment of an open frame stays behind, because an end word in a
  // later beat must still be able to set its end mark and status.
  reg [SW*BD_MRX_SEGS-1:0] take_c;
  reg [SW-1:0] entry;
  reg [BD_MRX_FIFO_AW-1:0] read_at;
  reg [BD_MRX_FIFO_AW:0] avail;
  reg [3:0] n;
  reg [3:0] upto_eop;
  reg [1:0] sops;
  reg [1:0] eops;
  reg stop;
  integer i;
  always @(*) begin
    take_c   = {(SW * BD_MRX_SEGS) {1'b0}};
    avail    = fill - {{BD_MRX_FIFO_AW{1'b0}}, tail_open};
    n        = 4'd0;
    upto_eop = 4'd0;
    sops     = 2'd0;
    eops     = 2'd0;
    stop     = 1'b0;
    read_at  = rd_ptr;
    entry    = {SW{1'b0}};
    for (i = 0; i < BD_MRX_SEGS; i = i + 1) begin
      read_at = rd_ptr + i[BD_MRX_FIFO_AW-1:0];
      entry   = mem_flat[SW*read_at+:SW];
      if ((i >= avail) || (entry[BD_MRX_SE_SOP] && (sops == 2'd2))) stop = 1'b1;
      if (!stop) begin
        take_c[SW*i+:SW] = entry;
        n = n + 4'd1;
        if (entry[BD_MRX_SE_SOP]) sops = sops + 2'd1;
        if (entry[BD_MRX_SE_EOP]) begin
          eops = eops + 2'd1;
          upto_eop = n;
          if (eops == 2'd2) stop = 1'b1;
        end
      end
    end
    // A beat that ends inside a frame must be full
    if (n != 4'd8) begin
      n = upto_eop;
      for (i = 0; i < BD_MRX_SEGS; i = i + 1) begin
        if (i >= upto_eop) take_c[SW*i+:SW] = {SW{1'b0}};
      end
    end
  end

  wire [BD_MRX_FIFO_AW:0] pushed = {3'd0, bd_mrx_delin_count};
  wire [BD_MRX_FIFO_AW:0] popped = {3'd0, n};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr               <= {BD_MRX_FIFO_AW{1'b0}};
      rd_ptr               <= {BD_MRX_FIFO_AW{1'b0}};
      fill                 <= {(BD_MRX_FIFO_AW + 1) {1'b0}};
      tail_open            <= 1'b0;
      bd_mrx_fifo_valid_s2 <= 1'b0;
      bd_mrx_ev_overflow   <= 1'b0;
    end else begin
      wr_ptr               <= wr_ptr + pushed[BD_MRX_FIFO_AW-1:0];
      rd_ptr               <= rd_ptr + popped[BD_MRX_FIFO_AW-1:0];
      fill                 <= fill + pushed - popped;
      tail_open            <= bd_mrx_delin_tail_open;
      bd_mrx_fifo_valid_s2 <= (n != 4'd0);
      bd_mrx_ev_overflow   <= ({25'd0, fill} + {25'd0, pushed} > BD_MRX_FIFO_DEPTH);
    end
  end

  // Segment storage needs no reset
  // The buffer takes up to nine segments and gives eight a cycle, so it is
  // held in flops rather than a macro.
  wire [BD_MRX_FIFO_AW-1:0] tail = wr_ptr - 1'b1;

  genvar slot;
  generate
    for (slot = 0; slot < BD_MRX_FIFO_DEPTH; slot = slot + 1) begin : g_slot
      localparam [BD_MRX_FIFO_AW-1:0] INDEX = slot;
      wire    [BD_MRX_FIFO_AW-1:0] offset = INDEX - wr_ptr;
      reg     [            SW-1:0] seg;
      reg                          write;
      reg     [            SW-1:0] write_seg;
      integer                      j;

      // Pick the incoming segment that lands here
      always @(*) begin
        write     = 1'b0;
        write_seg = {SW{1'b0}};
        for (j = 0; j < BD_MRX_BEAT_SEGS; j = j + 1) begin
          if ((offset == j[BD_MRX_FIFO_AW-1:0]) && (j < bd_mrx_delin_count)) begin
            write     = 1'b1;
            write_seg = bd_mrx_delin_seg[SW*j+:SW];
          end
        end
      end

      always @(posedge clk) begin
        if (write) begin
          seg <= write_seg;
        end else if (bd_mrx_delin_patch && (tail == INDEX)) begin
          seg[BD_MRX_SE_EOP] <= 1'b1;
          seg[BD_MRX_SE_STATUS+:STATUS_W] <= bd_mrx_delin_patch_status;
        end
      end

      assign mem_flat[SW*slot+:SW] = seg;
    end
  endgenerate

  // Beat data needs no reset
  always @(posedge clk) begin
    bd_mrx_fifo_seg_s2 <= take_c;
  end

endmodule
