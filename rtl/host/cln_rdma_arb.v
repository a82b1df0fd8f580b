module cln_rdma_arb #(
    parameter N = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] arb_request,
    input  wire         arb_advance,
    output wire [N-1:0] arb_grant
);

  localparam [N-1:0] ONE = 1;

  // requesters after the last winner go first
  reg  [N-1:0] arb_after_q;
  wire [N-1:0] arb_masked = arb_request & arb_after_q;
  wire [N-1:0] arb_first_masked = arb_masked & (~arb_masked + ONE);
  wire [N-1:0] arb_first_any = arb_request & (~arb_request + ONE);

  assign arb_grant = |arb_masked ? arb_first_masked : arb_first_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_after_q <= {N{1'b1}};
    end else if (arb_advance && |arb_request) begin
      arb_after_q <= ~((arb_grant << 1) - ONE);
    end
  end

endmodule
