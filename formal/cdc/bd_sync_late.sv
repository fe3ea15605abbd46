// Synchronizer models that resolve late

// Let the first flop miss an input change of the last step before its edge, so
// that bits crossing together may arrive a cycle apart as in silicon
module bd_sync_bit (
    input  wire clk,
    input  wire rst_n,
    input  wire d,
    output wire q
);

  (* anyseq *) wire late;
  reg d_last;
  reg meta;
  reg sync;

  always @($global_clock) d_last <= d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta <= 1'b0;
      sync <= 1'b0;
    end else begin
      meta <= late ? d_last : d;
      sync <= meta;
    end
  end

  assign q = sync;

endmodule

// Let a reset release of the last step before an edge resolve one edge late
module bd_sync_reset (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n,
    output wire first_out
);

  (* anyseq *) wire late;
  reg rst_last;
  reg meta;
  reg sync;
  reg released;
  reg first;

  always @($global_clock) rst_last <= rst_in_n;

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      meta <= 1'b0;
      sync <= 1'b0;
      released <= 1'b0;
      first <= 1'b0;
    end else begin
      meta <= rst_last || !late;
      sync <= meta;
      released <= meta;
      first <= meta && !released;
    end
  end

  assign rst_out_n = sync;
  assign first_out = first;

endmodule
