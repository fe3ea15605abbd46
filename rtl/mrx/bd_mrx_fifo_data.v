// MAC receive segment buffer payload slice

module bd_mrx_fifo_data (
    clk,
    bd_mrx_delin_data,
    bd_mrx_delin_sop,
    bd_mrx_delin_pend,
    bd_mrx_fifo_wr_ptr,
    bd_mrx_fifo_room,
    bd_mrx_fifo_skip,
    bd_mrx_fifo_carry_drop,
    bd_mrx_fifo_rd_ptr,
    bd_mrx_fifo_avail,
    bd_mrx_fifo_read_sop,
    bd_mrx_fifo_read_eop,
    bd_mrx_fifo_data_s2
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  parameter integer WIDTH = 16;

  localparam integer AW = BD_MRX_FIFO_AW;
  localparam integer FILL_W = BD_MRX_FIFO_AW + 1;
  localparam integer SEGS_IN = BD_MRX_BEAT_SEGS;

  input wire clk;

  // payload bits of the segments from delineation
  input wire [WIDTH*SEGS_IN-1:0] bd_mrx_delin_data;
  input wire [SEGS_IN-1:0] bd_mrx_delin_sop;
  input wire bd_mrx_delin_pend;

  // write placement and read selection from the buffer control
  input wire [AW-1:0] bd_mrx_fifo_wr_ptr;
  input wire [FILL_W-1:0] bd_mrx_fifo_room;
  input wire bd_mrx_fifo_skip;
  input wire bd_mrx_fifo_carry_drop;
  input wire [AW-1:0] bd_mrx_fifo_rd_ptr;
  input wire [FILL_W-1:0] bd_mrx_fifo_avail;
  input wire [BD_MRX_SEGS-1:0] bd_mrx_fifo_read_sop;
  input wire [BD_MRX_SEGS-1:0] bd_mrx_fifo_read_eop;

  // payload bits of the beat of segments
  output reg [WIDTH*BD_MRX_SEGS-1:0] bd_mrx_fifo_data_s2;

  wire [WIDTH*BD_MRX_FIFO_DEPTH-1:0] data_flat;

  // Find the first segment written, as the control does for its own fields. It is worked out
  // again here so that no path runs from the control's inputs to its outputs.
  wire place_discard = bd_mrx_fifo_skip | (bd_mrx_delin_pend & bd_mrx_fifo_carry_drop);
  reg [SEGS_IN-1:0] place_low;
  reg place_found;
  integer j;
  always @(*) begin
    place_low = {SEGS_IN{1'b0}};
    place_found = ~place_discard;
    place_low[0] = ~place_discard;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (!place_found && bd_mrx_delin_sop[j] &&
          !((j == 0) && bd_mrx_delin_pend && bd_mrx_fifo_carry_drop)) begin
        place_low[j] = 1'b1;
        place_found  = 1'b1;
      end
    end
  end

  // Write every incoming segment into its slot as the control places it
  genvar slot;
  generate
    for (slot = 0; slot < BD_MRX_FIFO_DEPTH; slot = slot + 1) begin : g_slot
      localparam [AW-1:0] INDEX = slot;
      wire [AW-1:0] place = INDEX - bd_mrx_fifo_wr_ptr;
      wire write = (place < SEGS_IN[AW-1:0]) && ({1'b0, place} < bd_mrx_fifo_room);
      reg [WIDTH-1:0] data;
      reg [SEGS_IN-1:0] pick;
      reg [WIDTH-1:0] write_data;
      integer k;
      integer m;

      // Pick the incoming segment that lands here
      always @(*) begin
        pick       = {SEGS_IN{1'b0}};
        write_data = {WIDTH{1'b0}};
        for (k = 0; k < SEGS_IN; k = k + 1) begin
          for (m = 0; m <= k; m = m + 1) begin
            if (place_low[m] && (place == k[AW-1:0] - m[AW-1:0])) pick[k] = 1'b1;
          end
          write_data = write_data | ({WIDTH{pick[k]}} & bd_mrx_delin_data[WIDTH*k+:WIDTH]);
        end
      end

      // Payload storage needs no reset
      always @(posedge clk) begin
        if (write) data <= write_data;
      end

      assign data_flat[WIDTH*slot+:WIDTH] = data;
    end
  endgenerate

  // Take whole frames, or eight segments, with at most two starts and two ends, as the control
  // does. The choice is made again here from the marks at the read pointer, because it settles
  // too late in the control to leave it.
  reg [BD_MRX_SEGS-1:0] keep;
  reg [3:0] n;
  reg [3:0] upto_eop;
  reg [1:0] sops;
  reg [1:0] eops;
  reg stop;
  integer t;
  always @(*) begin
    keep     = {BD_MRX_SEGS{1'b0}};
    n        = 4'd0;
    upto_eop = 4'd0;
    sops     = 2'd0;
    eops     = 2'd0;
    stop     = 1'b0;
    for (t = 0; t < BD_MRX_SEGS; t = t + 1) begin
      if ((t >= bd_mrx_fifo_avail) || (bd_mrx_fifo_read_sop[t] && (sops == 2'd2))) stop = 1'b1;
      if (!stop) begin
        keep[t] = 1'b1;
        n = n + 4'd1;
        if (bd_mrx_fifo_read_sop[t]) sops = sops + 2'd1;
        if (bd_mrx_fifo_read_eop[t]) begin
          eops = eops + 2'd1;
          upto_eop = n;
          if (eops == 2'd2) stop = 1'b1;
        end
      end
    end
    if (n != 4'd8) begin
      for (t = 0; t < BD_MRX_SEGS; t = t + 1) begin
        if (t >= upto_eop) keep[t] = 1'b0;
      end
    end
  end

  // Read the segments of the beat from the read pointer
  reg [WIDTH*BD_MRX_SEGS-1:0] take_c;
  reg [AW-1:0] read_at;
  integer i;
  always @(*) begin
    read_at = bd_mrx_fifo_rd_ptr;
    for (i = 0; i < BD_MRX_SEGS; i = i + 1) begin
      read_at = bd_mrx_fifo_rd_ptr + i[AW-1:0];
      take_c[WIDTH*i+:WIDTH] = {WIDTH{keep[i]}} & data_flat[WIDTH*read_at+:WIDTH];
    end
  end

  // Beat data needs no reset
  always @(posedge clk) begin
    bd_mrx_fifo_data_s2 <= take_c;
  end

endmodule
