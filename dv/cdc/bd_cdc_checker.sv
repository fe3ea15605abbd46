// Clock crossing assertions

module bd_cdc_ptr_checker #(
    parameter int AW = 3
) (
    input logic          wr_clk,
    input logic          wr_rst_n,
    input logic          wr_inc,
    input logic          wr_full,
    input logic [AW:0]   wr_gray,
    input logic          rd_clk,
    input logic          rd_rst_n,
    input logic          rd_inc,
    input logic [AW:0]   rd_fill,
    input logic [AW:0]   rd_gray,
    input logic [AW:0]   wr_bin,
    input logic [AW:0]   rd_bin,
    input logic [AW:0]   wr_level
);

  logic [AW:0] used;
  assign used = wr_bin - rd_bin;

  // Occupancy within depth and seen conservatively on both sides
  a_used_depth : assert property (@(posedge rd_clk) disable iff (!wr_rst_n || !rd_rst_n)
      used <= (1 << AW));
  a_rd_behind : assert property (@(posedge rd_clk) disable iff (!wr_rst_n || !rd_rst_n)
      rd_fill <= used);
  a_wr_ahead : assert property (@(posedge wr_clk) disable iff (!wr_rst_n || !rd_rst_n)
      wr_level >= used);

  // Write side: empty out of reset
  a_wr_empty_out_of_reset : assert property (@(posedge wr_clk)
      $rose(wr_rst_n) |-> wr_level == '0 && !wr_full);

  // Write side: one Gray bit a step, never past full
  a_wr_gray_step : assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      $countones(wr_gray ^ $past(wr_gray)) <= 1);
  a_wr_no_overrun : assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_inc |-> !wr_full);

  // Read side: empty out of reset
  a_rd_empty_out_of_reset : assert property (@(posedge rd_clk) $rose(rd_rst_n) |-> rd_fill == '0);

  // Read side: one Gray bit a step, never past empty, fill within depth
  a_rd_gray_step : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      $countones(rd_gray ^ $past(rd_gray)) <= 1);
  a_rd_no_underrun : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_inc |-> rd_fill != '0);
  a_rd_fill_range : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_fill <= (1 << AW));

endmodule

// Crossing FIFO entries against the two domain resets
module bd_cdc_fifo_checker #(
    parameter int AW = 3
) (
    input logic          clk_rx,
    input logic          rst_rx_n,
    input logic          wr_run,
    input logic          wr_en,
    input logic [AW-1:0] wr_addr,
    input logic [  AW:0] wr_level,
    input logic          clk_core,
    input logic          rst_core_n,
    input logic          rd_pop,
    input logic [AW-1:0] rd_addr
);

  localparam int DEPTH = 1 << AW;

  // Count writes and reads since the last reset of either domain
  logic any_rst_n;
  int unsigned wr_count;
  int unsigned rd_count;
  int unsigned used;

  assign any_rst_n = rst_rx_n && rst_core_n;
  assign used = wr_count - rd_count;

  always_ff @(posedge clk_rx or negedge any_rst_n) begin
    if (!any_rst_n) wr_count <= 0;
    else if (wr_en) wr_count <= wr_count + 1;
  end

  always_ff @(posedge clk_core or negedge any_rst_n) begin
    if (!any_rst_n) rd_count <= 0;
    else if (rd_pop) rd_count <= rd_count + 1;
  end

  // Both pointers follow the counts since the last reset of either domain
  a_wr_addr_follows : assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      wr_addr == AW'(wr_count));
  a_rd_addr_follows : assert property (@(posedge clk_core) disable iff (!rst_core_n)
      rd_addr == AW'(rd_count));

  // Read only an entry written since that reset, and never write over one not yet read
  a_read_written : assert property (@(posedge clk_core) disable iff (!rst_core_n)
      rd_pop |-> used != 0 && used <= DEPTH);
  a_no_overwrite : assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      wr_en |-> used < DEPTH);

  // Stopped writes leave both pointers at zero
  a_idle_empty : assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      !wr_run |-> wr_addr == '0 && wr_level == '0);

endmodule

module bd_cdc_data_checker (
    input logic       clk_rx,
    input logic       rst_rx_n,
    input logic       wr_delete,
    input logic       wr_frame,
    input logic [3:0] wr_level,
    input logic       clk_core,
    input logic       rst_core_n,
    input logic       rd_run,
    input logic [3:0] rd_fill,
    input logic       do_pass,
    input logic       in_frame,
    input logic       bd_cdc_valid
);

  // Reads only at or above the target while running
  a_take_target : assert property (@(posedge clk_core) disable iff (!rst_core_n)
      do_pass |-> rd_run && rd_fill >= 4'd1);

  // Deletion only between frames and above the window
  a_delete_between : assert property (@(posedge clk_rx) disable iff (!rst_rx_n)
      wr_delete |-> !wr_frame && wr_level >= 4'd6);

  // Nothing leaves while stopped and out of a frame
  a_quiet_stopped : assert property (@(posedge clk_core) disable iff (!rst_core_n)
      !rd_run && !in_frame |=> !bd_cdc_valid);

endmodule

module bd_cdc_link_checker (
    input logic clk_core,
    input logic rst_core_n,
    input logic rst_core_cross_n,
    input logic clk_rx,
    input logic rst_rx_n,
    input logic rst_rx_cross_n,
    input logic rd_ready,
    input logic wr_run,
    input logic rd_run
);

  // A reset of either domain holds both sides stopped
  a_core_stops_rx : assert property (@(posedge clk_rx) !rst_core_n |-> !rst_rx_cross_n && !wr_run);
  a_rx_stops_core : assert property (@(posedge clk_core) !rst_rx_n |-> !rst_core_cross_n && !rd_run);

  // Write only after the read side is ready, read only after the write side runs
  a_write_after_ready : assert property (@(posedge clk_rx) disable iff (!rst_rx_cross_n)
      wr_run |-> rd_ready);
  a_run_needs_write : assert property (@(posedge clk_core) disable iff (!rst_core_cross_n)
      rd_run |-> rd_ready && wr_run);

  // Once running, each side runs until the next reset
  a_wr_run_holds : assert property (@(posedge clk_rx) disable iff (!rst_rx_cross_n)
      wr_run |=> wr_run);
  a_rd_run_holds : assert property (@(posedge clk_core) disable iff (!rst_core_cross_n)
      rd_run |=> rd_run);

endmodule

bind bd_cdc_ptr bd_cdc_ptr_checker #(.AW(AW)) u_ptr_checker (.*);
bind bd_cdc_data bd_cdc_fifo_checker #(.AW(AW)) u_fifo_checker (.*);
bind bd_cdc_msg bd_cdc_fifo_checker #(.AW(AW)) u_fifo_checker (.*);
bind bd_cdc_data bd_cdc_data_checker u_data_checker (.*);
bind bd_cdc_link bd_cdc_link_checker u_link_checker (.*);
