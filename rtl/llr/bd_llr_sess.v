// Retry sessions and INIT exchange

module bd_llr_sess (
    clk,
    rst_n,
    retry_on,
    link_ok,
    cfg_llr_nack_resend,
    init_valid,
    init_epoch,
    init_ack_valid,
    init_ack_epoch,
    init_sent,
    init_ack_sent,
    tx_up,
    tx_start,
    rx_up,
    rx_start,
    drop,
    drop_local,
    init_due,
    tx_epoch,
    init_ack_due,
    rx_epoch,
    session_up,
    init_done,
    rx_init,
    link_drop
);

  // Shared constants: each unit uses only some of them
  // verilator lint_off UNUSEDPARAM
  `include "bd_defs.vh"
  `include "bd_llr.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire retry_on;
  input wire link_ok;
  input wire [BD_LLR_TIMER_W-1:0] cfg_llr_nack_resend;
  input wire init_valid;
  input wire [BD_MSG_EPOCH_W-1:0] init_epoch;
  input wire init_ack_valid;
  input wire [BD_MSG_EPOCH_W-1:0] init_ack_epoch;
  input wire init_sent;
  input wire init_ack_sent;
  output wire tx_up;
  output reg tx_start;
  output reg rx_up;
  output reg rx_start;
  output wire drop;
  output wire drop_local;
  output reg init_due;
  output reg [BD_MSG_EPOCH_W-1:0] tx_epoch;
  output reg init_ack_due;
  output reg [BD_MSG_EPOCH_W-1:0] rx_epoch;
  output wire session_up;
  output wire init_done;
  output wire rx_init;
  output wire link_drop;

  reg [1:0] tx_state;
  reg [BD_LLR_TIMER_W-1:0] init_timer;
  reg link_seen;
  reg retry_seen;

  // Drops: link lost, retry switched off, or a new INIT while the send session is up
  wire want = retry_on && link_ok;
  wire init_new = init_valid && (!rx_up || (init_epoch != rx_epoch));
  wire link_fall = link_seen && !link_ok;
  wire link_rise = !link_seen && link_ok;

  // Drop only when both directions are up. A new epoch that arrives while this end
  // still waits for INIT_ACK, or before its first INIT, only starts the receiver.
  // Dropping there would bump the local epoch, which the partner would take as a
  // new session in turn, so the two ends would restart each other during bring-up.
  wire init_drop = retry_on && link_ok && tx_up && rx_up && init_valid && (init_epoch != rx_epoch);

  assign drop_local = link_fall || (retry_seen && !retry_on);
  assign drop = drop_local || init_drop;
  assign tx_up = (tx_state == BD_LLR_TX_UP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state <= BD_LLR_TX_DOWN;
      tx_epoch <= {BD_MSG_EPOCH_W{1'b0}};
      init_timer <= {BD_LLR_TIMER_W{1'b0}};
      init_due <= 1'b0;
      tx_start <= 1'b0;
      rx_up <= 1'b0;
      rx_epoch <= {BD_MSG_EPOCH_W{1'b0}};
      rx_start <= 1'b0;
      init_ack_due <= 1'b0;
      link_seen <= 1'b0;
      retry_seen <= 1'b0;
    end else begin
      link_seen  <= link_ok;
      retry_seen <= retry_on;
      tx_start   <= 1'b0;
      rx_start   <= 1'b0;

      // Sender: INIT until the matching INIT_ACK
      if (!want || drop) begin
        tx_state <= BD_LLR_TX_DOWN;
        init_due <= 1'b0;
      end else begin
        case (tx_state)
          BD_LLR_TX_DOWN: begin
            tx_state   <= BD_LLR_TX_WAIT;
            tx_epoch   <= tx_epoch + 1'b1;
            init_due   <= 1'b1;
            init_timer <= {BD_LLR_TIMER_W{1'b0}};
          end
          BD_LLR_TX_WAIT: begin
            if (init_ack_valid && (init_ack_epoch == tx_epoch)) begin
              tx_state <= BD_LLR_TX_UP;
              tx_start <= 1'b1;
              init_due <= 1'b0;
            end else if (init_timer >= cfg_llr_nack_resend) begin
              init_due   <= 1'b1;
              init_timer <= {BD_LLR_TIMER_W{1'b0}};
            end else begin
              if (init_sent) init_due <= 1'b0;
              init_timer <= init_timer + 1'b1;
            end
          end
          default: init_due <= 1'b0;
        endcase
      end

      // Receiver: take a new epoch, answer every INIT
      if (!want || link_fall) begin
        rx_up <= 1'b0;
        init_ack_due <= 1'b0;
      end else if (init_valid) begin
        init_ack_due <= 1'b1;
        if (init_new) begin
          rx_up <= 1'b1;
          rx_epoch <= init_epoch;
          rx_start <= 1'b1;
        end
      end else if (init_ack_sent) begin
        init_ack_due <= 1'b0;
      end
    end
  end

  // Without retry the session follows the link
  assign session_up = retry_on ? tx_up : link_seen;
  assign init_done = retry_on ? tx_start : (link_rise && !retry_seen);
  assign rx_init = retry_on ? rx_start : (link_rise && !retry_seen);
  assign link_drop = drop;

endmodule
