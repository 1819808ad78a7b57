// Settings in force of one port

module krn_csr_port
  import krn_pkg::*;
  import krn_csr_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumPorts  = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // fixed word of a register write, in its write-back cycle
    input  logic                 load_valid,
    input  setting_word_t        load_word,
    input  logic          [31:0] load_data,
    // shadowed words read by a commit
    input  logic                 stage_valid,
    input  setting_word_t        stage_word,
    input  logic          [31:0] stage_data,
    input  logic                 apply,
    output krn_port_cfg_t        port_cfg
);

  localparam krn_port_cfg_t ResetCfg = live_reset(PortIndex, NumPorts);

  krn_port_cfg_t live;
  staged_t       staged;

  // Take a register that is not shadowed, or put the staged set into force
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= ResetCfg;
    end else if (apply) begin
      live <= with_staged(live, staged);
    end else if (load_valid) begin
      live <= load_live(live, load_word, load_data);
    end
  end

  // Stage the shadowed words of a commit
  always_ff @(posedge clk) begin
    if (stage_valid) begin
      staged <= load_staged(staged, stage_word, stage_data);
    end
  end

  assign port_cfg = live;

`ifndef SYNTHESIS
  // checks
  property p_no_load_at_apply;
    @(posedge clk) disable iff (!rst_n) !(apply && load_valid);
  endproperty
  a_no_load_at_apply :
  assert property (p_no_load_at_apply);

  property p_no_stage_at_apply;
    @(posedge clk) disable iff (!rst_n) !(apply && stage_valid);
  endproperty
  a_no_stage_at_apply :
  assert property (p_no_stage_at_apply);
`endif

endmodule
