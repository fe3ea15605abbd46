// MAC receive segment buffer and beat former

module bd_mrx_fifo (
    clk,
    rst_n,
    bd_mrx_delin_seg,
    bd_mrx_delin_count,
    bd_mrx_delin_patch,
    bd_mrx_delin_patch_status,
    bd_mrx_delin_tail_open,
    bd_mrx_delin_pend,
    bd_mrx_delin_carry_ts,
    bd_mrx_fifo_valid_s2,
    bd_mrx_fifo_seg_s2,
    bd_mrx_fifo_ts_keep_s1,
    bd_mrx_fifo_starts,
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
  localparam integer SEGS_IN = BD_MRX_BEAT_SEGS;
  localparam integer FILL_W = BD_MRX_FIFO_AW + 1;
  localparam integer STAMPS = BD_MRX_STAMPS;
  localparam [FILL_W-1:0] DEPTH = BD_MRX_FIFO_DEPTH[FILL_W-1:0];
  localparam [FILL_W-1:0] TS_LIMIT = BD_MRX_TS_LIMIT[FILL_W-1:0];

  input wire clk;
  input wire rst_n;

  // segments from delineation
  input wire [SW*BD_MRX_BEAT_SEGS-1:0] bd_mrx_delin_seg;
  input wire [COUNT_W-1:0] bd_mrx_delin_count;
  input wire bd_mrx_delin_patch;
  input wire [STATUS_W-1:0] bd_mrx_delin_patch_status;
  input wire bd_mrx_delin_tail_open;
  input wire bd_mrx_delin_pend;
  input wire bd_mrx_delin_carry_ts;

  // beat of segments
  output reg bd_mrx_fifo_valid_s2;
  output reg [SW*BD_MRX_SEGS-1:0] bd_mrx_fifo_seg_s2;

  // stamps of the beat whose frame starts were kept
  output reg [STAMPS-1:0] bd_mrx_fifo_ts_keep_s1;

  // frame starts held in the buffer and its output beat
  output reg [FILL_W-1:0] bd_mrx_fifo_starts;
  output reg bd_mrx_ev_overflow;

  wire [SW*BD_MRX_FIFO_DEPTH-1:0] mem_flat;
  reg [BD_MRX_FIFO_AW-1:0] wr_ptr;
  reg [BD_MRX_FIFO_AW-1:0] rd_ptr;
  reg [FILL_W-1:0] fill;
  reg [FILL_W-1:0] stamps;
  reg tail_open;
  reg skip;
  reg carry_drop;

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
  reg [2:0] stamps_read;
  reg [2:0] stamps_upto_eop;
  reg stop;
  integer i;
  always @(*) begin
    take_c          = {(SW * BD_MRX_SEGS) {1'b0}};
    avail           = fill - {{BD_MRX_FIFO_AW{1'b0}}, tail_open};
    n               = 4'd0;
    upto_eop        = 4'd0;
    sops            = 2'd0;
    eops            = 2'd0;
    stamps_read     = 3'd0;
    stamps_upto_eop = 3'd0;
    stop            = 1'b0;
    read_at         = rd_ptr;
    entry           = {SW{1'b0}};
    for (i = 0; i < BD_MRX_SEGS; i = i + 1) begin
      read_at = rd_ptr + i[BD_MRX_FIFO_AW-1:0];
      entry   = mem_flat[SW*read_at+:SW];
      if ((i >= avail) || (entry[BD_MRX_SE_SOP] && (sops == 2'd2))) stop = 1'b1;
      if (!stop) begin
        take_c[SW*i+:SW] = entry;
        n = n + 4'd1;
        if (entry[BD_MRX_SE_SOP]) sops = sops + 2'd1;
        if (entry[BD_MRX_SE_SOP] && entry[BD_MRX_SE_TS]) stamps_read = stamps_read + 3'd1;
        if (entry[BD_MRX_SE_EOP]) begin
          eops = eops + 2'd1;
          upto_eop = n;
          stamps_upto_eop = stamps_read;
          if (eops == 2'd2) stop = 1'b1;
        end
      end
    end
    // A beat that ends inside a frame must be full
    if (n != 4'd8) begin
      n = upto_eop;
      stamps_read = stamps_upto_eop;
      for (i = 0; i < BD_MRX_SEGS; i = i + 1) begin
        if (i >= upto_eop) take_c[SW*i+:SW] = {SW{1'b0}};
      end
    end
  end

  // Find the first start when the open frame is being discarded. A carried start that was
  // refused in the last beat is discarded with the rest of its frame.
  wire carried = bd_mrx_delin_pend & (bd_mrx_delin_count != {COUNT_W{1'b0}});
  wire carried_drop = carried & carry_drop;
  wire discard = skip | carried_drop;
  reg [COUNT_W-1:0] low;
  reg found;
  integer j;
  always @(*) begin
    low   = discard ? bd_mrx_delin_count : {COUNT_W{1'b0}};
    found = 1'b0;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (discard && !found && (j < bd_mrx_delin_count) && !((j == 0) && carried_drop) &&
          bd_mrx_delin_seg[SW*j+BD_MRX_SE_SOP]) begin
        low   = j[COUNT_W-1:0];
        found = 1'b1;
      end
    end
  end

  // Accept segments from the first start while they fit. One slot is kept free for the frame
  // that is open in the buffer, so that a frame cut by overflow can always take its end mark
  // even when its earlier segments have already left.
  wire [FILL_W-1:0] room = DEPTH - fill;
  wire [FILL_W-1:0] cap = (room == {FILL_W{1'b0}}) ? {FILL_W{1'b0}} : room - 1'b1;
  wire [FILL_W-1:0] ts_room = (stamps >= TS_LIMIT) ? {FILL_W{1'b0}} : TS_LIMIT - stamps;
  reg [SEGS_IN-1:0] fits;
  reg [FILL_W-1:0] used;
  reg [FILL_W-1:0] ts_used;
  reg [COUNT_W-1:0] high;
  reg refused;
  always @(*) begin
    used    = {FILL_W{1'b0}};
    ts_used = {FILL_W{1'b0}};
    high    = bd_mrx_delin_count;
    refused = 1'b0;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      fits[j] = 1'b0;
      if ((j >= low) && (j < bd_mrx_delin_count)) begin
        used = used + 1'b1;
        if (bd_mrx_delin_seg[SW*j+BD_MRX_SE_SOP] && bd_mrx_delin_seg[SW*j+BD_MRX_SE_TS])
          ts_used = ts_used + 1'b1;
        fits[j] = !refused && (used <= cap) && (ts_used <= ts_room);
        if (!fits[j] && !refused) begin
          high    = j[COUNT_W-1:0];
          refused = 1'b1;
        end
      end
    end
  end

  // The first refused segment of a frame already accepted goes to the kept slot, and ends the
  // frame there as truncated unless it is the frame's own end
  reg [SW-1:0] refused_seg;
  reg refused_sop;
  always @(*) begin
    refused_seg = {SW{1'b0}};
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (high == j[COUNT_W-1:0]) refused_seg = bd_mrx_delin_seg[SW*j+:SW];
    end
    refused_sop = refused_seg[BD_MRX_SE_SOP];
    if (!refused_seg[BD_MRX_SE_EOP]) begin
      refused_seg[BD_MRX_SE_EOP] = 1'b1;
      refused_seg[BD_MRX_SE_STATUS+:STATUS_W] = BD_ST_LENGTH;
    end
  end

  wire cut = refused & ~refused_sop;
  wire [COUNT_W-1:0] kept = high - low;
  wire [COUNT_W-1:0] written = kept + {{(COUNT_W - 1) {1'b0}}, cut};
  wire patch = bd_mrx_delin_patch & ~skip;
  wire [FILL_W-1:0] pushed = {{(FILL_W - COUNT_W) {1'b0}}, written};
  wire [FILL_W-1:0] popped = {3'd0, n};

  // Count the stamped starts written and read
  reg [2:0] stamps_written;
  always @(*) begin
    stamps_written = 3'd0;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (fits[j] && bd_mrx_delin_seg[SW*j+BD_MRX_SE_SOP] && bd_mrx_delin_seg[SW*j+BD_MRX_SE_TS])
        stamps_written = stamps_written + 3'd1;
    end
  end

  // Count the starts written, and those that leave the output beat. The output beat is
  // counted with the buffer so that the count is not taken behind the read selection.
  reg [3:0] starts_written;
  reg [3:0] starts_out;
  always @(*) begin
    starts_written = 4'd0;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (fits[j] && bd_mrx_delin_seg[SW*j+BD_MRX_SE_SOP]) starts_written = starts_written + 4'd1;
    end
    starts_out = 4'd0;
    for (j = 0; j < BD_MRX_SEGS; j = j + 1) begin
      if (bd_mrx_fifo_valid_s2 && bd_mrx_fifo_seg_s2[SW*j+BD_MRX_SE_SOP])
        starts_out = starts_out + 4'd1;
    end
  end

  // Decide now on a stamped start that the beat leaves in its half segment, by reserving its
  // slot and stamp, because its stamp goes to the queue before the segment arrives
  wire carry_fit = ~refused & (used < cap) & (ts_used < ts_room);
  wire carry_refused = bd_mrx_delin_carry_ts & ~carry_fit;

  // Tell the stamp queue which stamps of the beat survived, in start order. The start carried
  // in from the last beat has its stamp there.
  reg [STAMPS-1:0] ts_keep_c;
  reg [1:0] rank;
  always @(*) begin
    ts_keep_c = {STAMPS{1'b1}};
    rank      = 2'd0;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if ((j < bd_mrx_delin_count) && !((j == 0) && bd_mrx_delin_pend) &&
          bd_mrx_delin_seg[SW*j+BD_MRX_SE_SOP] && bd_mrx_delin_seg[SW*j+BD_MRX_SE_TS]) begin
        ts_keep_c[rank[0]] = fits[j];
        rank               = rank + 2'd1;
      end
    end
    if (bd_mrx_delin_carry_ts) ts_keep_c[rank[0]] = carry_fit;
  end

  // Keep the tail of an open frame behind only while the whole beat went in
  wire all_in = ~refused & (low != bd_mrx_delin_count);
  wire tail_open_next = (bd_mrx_delin_count == {COUNT_W{1'b0}}) ? (tail_open & ~patch) :
      (all_in & bd_mrx_delin_tail_open);
  wire skip_next = refused | (discard & (low == bd_mrx_delin_count));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr               <= {BD_MRX_FIFO_AW{1'b0}};
      rd_ptr               <= {BD_MRX_FIFO_AW{1'b0}};
      fill                 <= {FILL_W{1'b0}};
      tail_open            <= 1'b0;
      skip                 <= 1'b0;
      bd_mrx_fifo_valid_s2 <= 1'b0;
      bd_mrx_ev_overflow   <= 1'b0;
    end else begin
      wr_ptr               <= wr_ptr + pushed[BD_MRX_FIFO_AW-1:0];
      rd_ptr               <= rd_ptr + popped[BD_MRX_FIFO_AW-1:0];
      fill                 <= fill + pushed - popped;
      tail_open            <= tail_open_next;
      skip                 <= skip_next;
      bd_mrx_fifo_valid_s2 <= (n != 4'd0);
      bd_mrx_ev_overflow   <= refused | carry_refused;
    end
  end

  // Track the stamped starts and their verdicts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamps                 <= {FILL_W{1'b0}};
      bd_mrx_fifo_starts     <= {FILL_W{1'b0}};
      carry_drop             <= 1'b0;
      bd_mrx_fifo_ts_keep_s1 <= {STAMPS{1'b1}};
    end else begin
      stamps <= stamps + {{(FILL_W - 3) {1'b0}}, stamps_written} -
          {{(FILL_W - 3) {1'b0}}, stamps_read};
      bd_mrx_fifo_starts <= bd_mrx_fifo_starts + {{(FILL_W - 4) {1'b0}}, starts_written} -
          {{(FILL_W - 4) {1'b0}}, starts_out};
      if (carried | bd_mrx_delin_carry_ts) carry_drop <= carry_refused;
      bd_mrx_fifo_ts_keep_s1 <= ts_keep_c;
    end
  end

  // Segment storage needs no reset
  // The buffer takes up to nine segments and gives eight a cycle, so it is
  // held in flops rather than a macro.
  wire [BD_MRX_FIFO_AW-1:0] tail = wr_ptr - 1'b1;

  // Number the slots from where the first incoming segment would land
  wire [BD_MRX_FIFO_AW-1:0] base = wr_ptr - {{(BD_MRX_FIFO_AW - COUNT_W) {1'b0}}, low};

  genvar slot;
  generate
    for (slot = 0; slot < BD_MRX_FIFO_DEPTH; slot = slot + 1) begin : g_slot
      localparam [BD_MRX_FIFO_AW-1:0] INDEX = slot;
      wire    [BD_MRX_FIFO_AW-1:0] place = INDEX - base;
      reg     [            SW-1:0] seg;
      reg                          write;
      reg     [            SW-1:0] write_seg;
      integer                      k;

      // Pick the incoming segment that lands here
      always @(*) begin
        write     = 1'b0;
        write_seg = {SW{1'b0}};
        for (k = 0; k < SEGS_IN; k = k + 1) begin
          if (fits[k] && (place == k[BD_MRX_FIFO_AW-1:0])) begin
            write     = 1'b1;
            write_seg = bd_mrx_delin_seg[SW*k+:SW];
          end
        end
        if (cut && (place == {{(BD_MRX_FIFO_AW - COUNT_W) {1'b0}}, high})) begin
          write     = 1'b1;
          write_seg = refused_seg;
        end
      end

      always @(posedge clk) begin
        if (write) begin
          seg <= write_seg;
        end else if (patch && (tail == INDEX)) begin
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
