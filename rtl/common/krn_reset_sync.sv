// Reset synchronizer

module krn_reset_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic rst_sync_n
);

  logic [Stages-1:0] chain;

  // assert at once, release after the chain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= '0;
    end else begin
      chain <= {chain[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = chain[Stages-1];

`ifndef SYNTHESIS
  // checks
  property p_release_after_chain;
    @(posedge clk) disable iff (!rst_n) $rose(rst_sync_n) |-> $past(chain[Stages-2]);
  endproperty
  a_release_after_chain: assert property (p_release_after_chain);
`endif

endmodule
