// MAC receive segment buffer control

module bd_mrx_fifo_ctrl (
    clk,
    rst_n,
    bd_mrx_delin_side,
    bd_mrx_delin_count,
    bd_mrx_delin_patch,
    bd_mrx_delin_patch_status,
    bd_mrx_delin_tail_open,
    bd_mrx_delin_pend,
    bd_mrx_delin_carry_ts,
    bd_mrx_delin_pend_start,
    bd_mrx_fifo_wr_ptr,
    bd_mrx_fifo_room,
    bd_mrx_fifo_skip,
    bd_mrx_fifo_carry_drop,
    bd_mrx_fifo_rd_ptr,
    bd_mrx_fifo_avail,
    bd_mrx_fifo_read_sop,
    bd_mrx_fifo_read_eop,
    bd_mrx_fifo_valid_s2,
    bd_mrx_fifo_side_s2,
    bd_mrx_fifo_ts_keep_s1,
    bd_mrx_held_starts,
    bd_mrx_ev_overflow
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_mrx.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SW = BD_MRX_SE_W;
  localparam integer SEG_W = BD_MRX_SEG_W;
  localparam integer AW = BD_MRX_FIFO_AW;
  localparam integer COUNT_W = 4;
  localparam integer STATUS_W = 3;
  localparam integer SEGS_IN = BD_MRX_BEAT_SEGS;
  localparam integer FILL_W = BD_MRX_FIFO_AW + 1;
  localparam integer STAMPS = BD_MRX_STAMPS;
  localparam [FILL_W-1:0] DEPTH = BD_MRX_FIFO_DEPTH[FILL_W-1:0];
  localparam [FILL_W-1:0] TS_LIMIT = BD_MRX_TS_LIMIT[FILL_W-1:0];

  // Marks and frame fields of an entry, the part above the payload
  localparam integer CW = SW - SEG_W;
  localparam integer SIDE_EOP = BD_MRX_SE_EOP - SEG_W;
  localparam integer SIDE_STATUS = BD_MRX_SE_STATUS - SEG_W;
  localparam integer SIDE_SOP = BD_MRX_SE_SOP - SEG_W;

  input wire clk;
  input wire rst_n;

  // segments from delineation, without their payload
  input wire [CW*BD_MRX_BEAT_SEGS-1:0] bd_mrx_delin_side;
  input wire [COUNT_W-1:0] bd_mrx_delin_count;
  input wire bd_mrx_delin_patch;
  input wire [STATUS_W-1:0] bd_mrx_delin_patch_status;
  input wire bd_mrx_delin_tail_open;
  input wire bd_mrx_delin_pend;
  input wire bd_mrx_delin_carry_ts;
  input wire bd_mrx_delin_pend_start;

  // payload writes and reads
  output wire [AW-1:0] bd_mrx_fifo_wr_ptr;
  output wire [FILL_W-1:0] bd_mrx_fifo_room;
  output wire bd_mrx_fifo_skip;
  output wire bd_mrx_fifo_carry_drop;
  output wire [AW-1:0] bd_mrx_fifo_rd_ptr;
  output wire [FILL_W-1:0] bd_mrx_fifo_avail;
  output reg [BD_MRX_SEGS-1:0] bd_mrx_fifo_read_sop;
  output reg [BD_MRX_SEGS-1:0] bd_mrx_fifo_read_eop;

  // beat of segments, without their payload
  output reg bd_mrx_fifo_valid_s2;
  output reg [CW*BD_MRX_SEGS-1:0] bd_mrx_fifo_side_s2;

  // stamps of the beat whose frame starts were kept
  output reg [STAMPS-1:0] bd_mrx_fifo_ts_keep_s1;

  // frame starts behind delineation that the client bus has still to carry
  output wire [BD_MRX_HELD_W-1:0] bd_mrx_held_starts;
  output reg bd_mrx_ev_overflow;

  // Give every incoming entry its full width with a zero payload, so the fields keep their offsets
  reg [SW*BD_MRX_BEAT_SEGS-1:0] in_seg;
  integer e;
  always @(*) begin
    for (e = 0; e < BD_MRX_BEAT_SEGS; e = e + 1)
    in_seg[SW*e+:SW] = {bd_mrx_delin_side[CW*e+:CW], {SEG_W{1'b0}}};
  end

  wire [CW*BD_MRX_FIFO_DEPTH-1:0] side_flat;
  reg [BD_MRX_FIFO_AW-1:0] rd_ptr;
  reg tail_open;
  reg cut_open;
  reg skip;
  reg carry_drop;

  // The write pointer, fill and stamp count are kept without the last beat's push, which is
  // registered as its bounds and added in the next cycle. This keeps the push decision off
  // the pointer and fill adders, because it is settled late in the delineation cycle.
  reg [BD_MRX_FIFO_AW-1:0] wr_base;
  reg [FILL_W-1:0] fill_base;
  reg [FILL_W-1:0] stamps_base;
  reg [COUNT_W-1:0] push_low;
  reg [COUNT_W-1:0] push_high;
  reg push_cut;
  reg [SEGS_IN-1:0] push_stamped;
  wire [COUNT_W-1:0] last_pushed = push_high - push_low + {{(COUNT_W - 1) {1'b0}}, push_cut};
  reg [2:0] last_stamped;
  integer c;
  always @(*) begin
    last_stamped = 3'd0;
    for (c = 0; c < SEGS_IN; c = c + 1) last_stamped = last_stamped + {2'd0, push_stamped[c]};
  end

  wire [BD_MRX_FIFO_AW-1:0] wr_ptr = wr_base + {{(BD_MRX_FIFO_AW - COUNT_W) {1'b0}}, last_pushed};
  wire [FILL_W-1:0] fill = fill_base + {{(FILL_W - COUNT_W) {1'b0}}, last_pushed};
  wire [FILL_W-1:0] stamps = stamps_base + {{(FILL_W - 3) {1'b0}}, last_stamped};

  // Take whole frames, or eight segments, with at most two starts and two ends.
  // The last segment of an open frame stays behind, because an end word in a
  // later beat must still be able to set its end mark and status.
  reg [CW*BD_MRX_SEGS-1:0] take_c;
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
    take_c               = {(CW * BD_MRX_SEGS) {1'b0}};
    bd_mrx_fifo_read_sop = {BD_MRX_SEGS{1'b0}};
    bd_mrx_fifo_read_eop = {BD_MRX_SEGS{1'b0}};
    avail                = fill - {{BD_MRX_FIFO_AW{1'b0}}, tail_open | cut_open};
    n                    = 4'd0;
    upto_eop             = 4'd0;
    sops                 = 2'd0;
    eops                 = 2'd0;
    stamps_read          = 3'd0;
    stamps_upto_eop      = 3'd0;
    stop                 = 1'b0;
    read_at              = rd_ptr;
    entry                = {SW{1'b0}};
    for (i = 0; i < BD_MRX_SEGS; i = i + 1) begin
      read_at = rd_ptr + i[BD_MRX_FIFO_AW-1:0];
      entry = {side_flat[CW*read_at+:CW], {SEG_W{1'b0}}};
      bd_mrx_fifo_read_sop[i] = entry[BD_MRX_SE_SOP];
      bd_mrx_fifo_read_eop[i] = entry[BD_MRX_SE_EOP];
      if ((i >= avail) || (entry[BD_MRX_SE_SOP] && (sops == 2'd2))) stop = 1'b1;
      if (!stop) begin
        take_c[CW*i+:CW] = entry[SEG_W+:CW];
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
        if (i >= upto_eop) take_c[CW*i+:CW] = {CW{1'b0}};
      end
    end
  end

  // Mark the segments of the beat and the starts a discard can resume at. A carried start that
  // was refused in the last beat is discarded with the rest of its frame.
  wire carried = bd_mrx_delin_pend & (bd_mrx_delin_count != {COUNT_W{1'b0}});
  wire carried_drop = carried & carry_drop;
  wire discard = skip | carried_drop;
  reg [SEGS_IN-1:0] present;
  reg [SEGS_IN-1:0] stamped;
  reg [SEGS_IN-1:0] starts_in;
  reg [SEGS_IN-1:0] resume;
  integer j;
  always @(*) begin
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      present[j] = (j < bd_mrx_delin_count);
      stamped[j] = present[j] & in_seg[SW*j+BD_MRX_SE_SOP] & in_seg[SW*j+BD_MRX_SE_TS];
      starts_in[j] = present[j] & in_seg[SW*j+BD_MRX_SE_SOP];
      resume[j] = present[j] & in_seg[SW*j+BD_MRX_SE_SOP] & !((j == 0) && carried_drop);
    end
  end

  // Take the segments from the first start when the open frame is discarded, else all of them
  reg [COUNT_W-1:0] low;
  reg [SEGS_IN-1:0] taken;
  reg found;
  always @(*) begin
    low   = discard ? bd_mrx_delin_count : {COUNT_W{1'b0}};
    found = 1'b0;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (discard && !found && resume[j]) begin
        low   = j[COUNT_W-1:0];
        found = 1'b1;
      end
      taken[j] = present[j] & (~discard | found);
    end
  end

  // Compare the room with every count a beat can use, from registers alone. One slot is kept
  // free for the frame that is open in the buffer, so that a frame cut by overflow can always
  // take its end mark even when its earlier segments have already left.
  wire [FILL_W-1:0] room = DEPTH - fill;
  wire [FILL_W-1:0] cap = (room == {FILL_W{1'b0}}) ? {FILL_W{1'b0}} : room - 1'b1;
  wire [FILL_W-1:0] ts_room = (stamps >= TS_LIMIT) ? {FILL_W{1'b0}} : TS_LIMIT - stamps;
  reg [SEGS_IN+1:0] cap_has;
  reg [SEGS_IN+1:1] ts_has;
  integer u;
  always @(*) begin
    for (u = 0; u < SEGS_IN + 2; u = u + 1) cap_has[u] = (cap >= u[FILL_W-1:0]);
    for (u = 1; u < SEGS_IN + 2; u = u + 1) ts_has[u] = (ts_room >= u[FILL_W-1:0]);
  end

  // Accept each taken segment whose count and stamp count from the first one fit. Both counts
  // grow along the beat, so the accepted segments are always a leading run of the taken ones.
  // The counts are kept as thermometers and met against the room by index, because adders
  // here would sit behind the late segment count.
  reg [SEGS_IN:0] count_fits;
  reg [SEGS_IN:0] ts_count;
  reg [SEGS_IN-1:0] ts_fits;
  reg [SEGS_IN-1:0] fits;
  reg [SEGS_IN-1:0] denied;
  integer l;
  always @(*) begin
    ts_count = {{SEGS_IN{1'b0}}, 1'b1};
    for (j = 0; j <= SEGS_IN; j = j + 1) begin
      count_fits[j] = 1'b0;
      for (l = 0; l <= j; l = l + 1) begin
        if (low == l[COUNT_W-1:0]) count_fits[j] = cap_has[j-l+1];
      end
    end
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (stamped[j] && taken[j]) ts_count = {ts_count[SEGS_IN-1:0], 1'b1};
      ts_fits[j] = &(~ts_count[SEGS_IN:1] | ts_has[SEGS_IN:1]);
      fits[j]    = taken[j] & count_fits[j] & ts_fits[j];
      denied[j]  = taken[j] & ~(count_fits[j] & ts_fits[j]);
    end
  end

  // Find the first refused segment
  wire refused = |denied;
  reg [COUNT_W-1:0] high;
  reg refused_sop;
  reg refused_eop;
  always @(*) begin
    high        = bd_mrx_delin_count;
    refused_sop = 1'b0;
    refused_eop = 1'b0;
    for (j = SEGS_IN - 1; j >= 0; j = j - 1) begin
      if (denied[j]) begin
        high        = j[COUNT_W-1:0];
        refused_sop = in_seg[SW*j+BD_MRX_SE_SOP];
        refused_eop = in_seg[SW*j+BD_MRX_SE_EOP];
      end
    end
  end

  // The first refused segment of a frame already accepted goes to the kept slot. Unless it is
  // the frame's own end, it is closed as truncated by a patch in the next cycle, and held back
  // from the reader until then.
  wire cut = refused & ~refused_sop;
  wire cut_next = cut & ~refused_eop;
  wire patch = (bd_mrx_delin_patch & ~skip) | cut_open;
  wire [STATUS_W-1:0] patch_status = cut_open ? BD_ST_LENGTH : bd_mrx_delin_patch_status;
  wire [FILL_W-1:0] popped = {3'd0, n};

  // Count the starts written, and those that leave the output beat. The output beat is
  // counted with the buffer so that the count is not taken behind the read selection. The
  // starts written are registered first and added from registers, as the stamps are.
  reg [SEGS_IN-1:0] push_starts;
  reg [3:0] last_starts;
  reg [3:0] starts_out;
  reg [FILL_W-1:0] starts_base;
  always @(*) begin
    last_starts = 4'd0;
    for (j = 0; j < SEGS_IN; j = j + 1) last_starts = last_starts + {3'd0, push_starts[j]};
    starts_out = 4'd0;
    for (j = 0; j < BD_MRX_SEGS; j = j + 1) begin
      if (bd_mrx_fifo_valid_s2 && bd_mrx_fifo_side_s2[CW*j+SIDE_SOP])
        starts_out = starts_out + 4'd1;
    end
  end

  wire [FILL_W-1:0] fifo_starts = starts_base + {{(FILL_W - 4) {1'b0}}, last_starts};

  // Decide now on a stamped start that the beat leaves in its half segment, by reserving its
  // slot and stamp, because its stamp goes to the queue before the segment arrives
  wire carry_count_fits = count_fits[bd_mrx_delin_count];
  wire carry_ts_fits = ts_has[1] & (&(~ts_count[SEGS_IN:1] | ts_has[SEGS_IN+1:2]));
  wire carry_fit = ~refused & carry_count_fits & carry_ts_fits;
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
          in_seg[SW*j+BD_MRX_SE_SOP] && in_seg[SW*j+BD_MRX_SE_TS]) begin
        ts_keep_c[rank[0]] = fits[j];
        rank               = rank + 2'd1;
      end
    end
    if (bd_mrx_delin_carry_ts) ts_keep_c[rank[0]] = carry_fit;
  end

  // Keep the tail of an open frame behind only while the whole beat went in
  wire any_taken = |taken;
  wire all_in = ~refused & any_taken;
  wire tail_open_next = (bd_mrx_delin_count == {COUNT_W{1'b0}}) ? (tail_open & ~patch) :
      (all_in & bd_mrx_delin_tail_open);
  wire skip_next = refused | (discard & ~any_taken);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_base              <= {BD_MRX_FIFO_AW{1'b0}};
      rd_ptr               <= {BD_MRX_FIFO_AW{1'b0}};
      fill_base            <= {FILL_W{1'b0}};
      push_low             <= {COUNT_W{1'b0}};
      push_high            <= {COUNT_W{1'b0}};
      push_cut             <= 1'b0;
      tail_open            <= 1'b0;
      cut_open             <= 1'b0;
      skip                 <= 1'b0;
      bd_mrx_fifo_valid_s2 <= 1'b0;
      bd_mrx_ev_overflow   <= 1'b0;
    end else begin
      wr_base              <= wr_ptr;
      rd_ptr               <= rd_ptr + popped[BD_MRX_FIFO_AW-1:0];
      fill_base            <= fill - popped;
      push_low             <= low;
      push_high            <= high;
      push_cut             <= cut;
      tail_open            <= tail_open_next;
      cut_open             <= cut_next;
      skip                 <= skip_next;
      bd_mrx_fifo_valid_s2 <= (n != 4'd0);
      bd_mrx_ev_overflow   <= refused | carry_refused;
    end
  end

  // Track the stamped starts and their verdicts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamps_base            <= {FILL_W{1'b0}};
      push_stamped           <= {SEGS_IN{1'b0}};
      starts_base            <= {FILL_W{1'b0}};
      push_starts            <= {SEGS_IN{1'b0}};
      carry_drop             <= 1'b0;
      bd_mrx_fifo_ts_keep_s1 <= {STAMPS{1'b1}};
    end else begin
      stamps_base  <= stamps - {{(FILL_W - 3) {1'b0}}, stamps_read};
      push_stamped <= fits & stamped;
      starts_base  <= fifo_starts - {{(FILL_W - 4) {1'b0}}, starts_out};
      push_starts  <= fits & starts_in;
      if (carried | bd_mrx_delin_carry_ts) carry_drop <= carry_refused;
      bd_mrx_fifo_ts_keep_s1 <= ts_keep_c;
    end
  end

  // Segment storage needs no reset
  // The buffer takes up to nine segments and gives eight a cycle, so it is
  // held in flops rather than a macro. The payload is held in slices of its own.
  wire [BD_MRX_FIFO_AW-1:0] tail = wr_ptr - 1'b1;

  // Place the incoming segments from the first start when the open frame is discarded, with
  // neither the segment count nor the accept decision. Where the two would differ, no segment
  // is taken and every write lands in a free slot.
  wire place_discard = skip | (bd_mrx_delin_pend & carry_drop);
  reg [SEGS_IN-1:0] place_low;
  reg place_found;
  always @(*) begin
    place_low = {SEGS_IN{1'b0}};
    place_found = ~place_discard;
    place_low[0] = ~place_discard;
    for (j = 0; j < SEGS_IN; j = j + 1) begin
      if (!place_found && in_seg[SW*j+BD_MRX_SE_SOP] &&
          !((j == 0) && bd_mrx_delin_pend && carry_drop)) begin
        place_low[j] = 1'b1;
        place_found  = 1'b1;
      end
    end
  end

  // Write every incoming segment from the first one taken into the free slots from the write
  // pointer, whether or not it is accepted. A slot past the accepted segments is not counted
  // in the fill, so this keeps the accept decision off the slot write enables.
  genvar slot;
  generate
    for (slot = 0; slot < BD_MRX_FIFO_DEPTH; slot = slot + 1) begin : g_slot
      localparam [BD_MRX_FIFO_AW-1:0] INDEX = slot;
      wire [BD_MRX_FIFO_AW-1:0] place = INDEX - wr_ptr;
      wire write = (place < SEGS_IN[BD_MRX_FIFO_AW-1:0]) && ({1'b0, place} < room);
      reg [CW-1:0] seg;
      reg [SEGS_IN-1:0] pick;
      reg [CW-1:0] write_seg;
      integer k;
      integer m;

      // Pick the incoming segment that lands here
      always @(*) begin
        pick      = {SEGS_IN{1'b0}};
        write_seg = {CW{1'b0}};
        for (k = 0; k < SEGS_IN; k = k + 1) begin
          for (m = 0; m <= k; m = m + 1) begin
            if (place_low[m] && (place == k[BD_MRX_FIFO_AW-1:0] - m[BD_MRX_FIFO_AW-1:0]))
              pick[k] = 1'b1;
          end
          write_seg = write_seg | ({CW{pick[k]}} & bd_mrx_delin_side[CW*k+:CW]);
        end
      end

      always @(posedge clk) begin
        if (write) begin
          seg <= write_seg;
        end else if (patch && (tail == INDEX)) begin
          seg[SIDE_EOP] <= 1'b1;
          seg[SIDE_STATUS+:STATUS_W] <= patch_status;
        end
      end

      assign side_flat[CW*slot+:CW] = seg;
    end
  endgenerate

  // Hand the payload slices their pointers and the segments kept in the beat
  assign bd_mrx_fifo_wr_ptr = wr_ptr;
  assign bd_mrx_fifo_room = room;
  assign bd_mrx_fifo_skip = skip;
  assign bd_mrx_fifo_carry_drop = carry_drop;
  assign bd_mrx_fifo_rd_ptr = rd_ptr;
  assign bd_mrx_fifo_avail = avail;

  // Count the starts of the two beats in the FCS stages, so that the retry unit can tell which
  // starts were on the line ahead of a message. The start in the half segment of delineation is
  // registered here from its next value.
  reg [1:0] starts_s3;
  reg [1:0] starts_s4;
  reg pend_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_s3  <= 2'd0;
      starts_s4  <= 2'd0;
      pend_start <= 1'b0;
    end else begin
      starts_s3  <= starts_out[1:0];
      starts_s4  <= starts_s3;
      pend_start <= bd_mrx_delin_pend_start;
    end
  end

  assign bd_mrx_held_starts = {{(BD_MRX_HELD_W - BD_MRX_FIFO_AW - 1) {1'b0}}, fifo_starts} +
      {{(BD_MRX_HELD_W - 2) {1'b0}}, starts_s3} + {{(BD_MRX_HELD_W - 2) {1'b0}}, starts_s4} +
      {{(BD_MRX_HELD_W - 1) {1'b0}}, pend_start};

  // Beat data needs no reset
  always @(posedge clk) begin
    bd_mrx_fifo_side_s2 <= take_c;
  end

endmodule
