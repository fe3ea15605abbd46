// Clock crossing assertions

module bd_cdc_ptr_checker #(
    parameter int AW = 3
) (
    input logic          wr_clk,
    input logic          wr_rst_n,
    input logic          wr_clear,
    input logic          wr_inc,
    input logic          wr_full,
    input logic [AW:0]   wr_gray,
    input logic          rd_clk,
    input logic          rd_rst_n,
    input logic          rd_clear,
    input logic          rd_inc,
    input logic [AW:0]   rd_fill,
    input logic [AW:0]   rd_gray,
    input logic [AW:0]   wr_bin,
    input logic [AW:0]   rd_bin,
    input logic [AW:0]   wr_level
);

  logic [AW:0] used;
  assign used = wr_bin - rd_bin;

  // Properties also proved by the formal harness
  a_used_depth : assert property (@(posedge rd_clk)
      disable iff (!wr_rst_n || !rd_rst_n || wr_clear || rd_clear) used <= (1 << AW));
  a_rd_behind : assert property (@(posedge rd_clk)
      disable iff (!wr_rst_n || !rd_rst_n || wr_clear || rd_clear) rd_fill <= used);
  a_wr_ahead : assert property (@(posedge wr_clk)
      disable iff (!wr_rst_n || !rd_rst_n || wr_clear || rd_clear) wr_level >= used);

  // Write side: empty out of reset
  // Checked on the first edge after reset, which the clear-qualified level checks above skip.
  a_wr_empty_out_of_reset : assert property (@(posedge wr_clk)
      $rose(wr_rst_n) |-> wr_level == '0 && !wr_full);

  // Write side: one Gray bit a step, never past full
  a_wr_gray_step : assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
      !$past(wr_clear) && !wr_clear |-> $countones(wr_gray ^ $past(wr_gray)) <= 1);
  a_wr_no_overrun : assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_inc |-> !wr_full);

  // Read side: empty out of reset
  a_rd_empty_out_of_reset : assert property (@(posedge rd_clk) $rose(rd_rst_n) |-> rd_fill == '0);

  // Read side: one Gray bit a step, never past empty, fill within depth
  a_rd_gray_step : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      !$past(rd_clear) && !rd_clear |-> $countones(rd_gray ^ $past(rd_gray)) <= 1);
  a_rd_no_underrun : assert property (@(posedge rd_clk) disable iff (!rd_rst_n)
      rd_inc |-> rd_fill != '0);
  a_rd_fill_range : assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_clear)
      rd_fill <= (1 << AW));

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
    input logic rd_run,
    input logic wr_run_core,
    input logic [1:0] core_state,
    input logic core_up
);

  // Run only while the write side runs and the request is up
  a_run_needs_up : assert property (@(posedge clk_core) disable iff (!rst_core_n)
      rd_run |-> core_up && wr_run_core);
  a_run_drops : assert property (@(posedge clk_core) disable iff (!rst_core_n)
      core_state == 2'd3 && !wr_run_core |=> core_state == 2'd0);

endmodule

bind bd_cdc_ptr bd_cdc_ptr_checker #(.AW(AW)) u_ptr_checker (.*);
bind bd_cdc_data bd_cdc_data_checker u_data_checker (.*);
bind bd_cdc_link bd_cdc_link_checker u_link_checker (.*);
