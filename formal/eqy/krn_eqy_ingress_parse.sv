// Ingress parser of the small build

// Ports are declared in the body so that they can take the types of krn_types.svh.
module krn_eqy_ingress_parse (
    clk,
    rst_n,
    trust_dscp,
    default_prio,
    pcp_prio,
    dscp_prio,
    tc_mc_queue,
    tok_valid,
    tok,
    adm_req_valid,
    adm_req,
    start_push,
    start_rec
);
  import krn_pkg::*;

  localparam krn_cfg_t Cfg = KrnCfgSmall;

  `include "krn_params.svh"
  `include "krn_types.svh"

  `include "krn_ingress_types.svh"

  input logic clk;
  input logic rst_n;
  input logic trust_dscp;
  input logic [2:0] default_prio;
  input logic [NumPrios-1:0][2:0] pcp_prio;
  input logic [63:0][2:0] dscp_prio;
  input logic [NumPrios-1:0][1:0] tc_mc_queue;
  input logic tok_valid;
  input hdr_tok_t tok;
  output logic adm_req_valid;
  output adm_req_t adm_req;
  output logic start_push;
  output start_rec_t start_rec;

  krn_ingress_parse #(
      .Cfg        (Cfg),
      .hdr_tok_t  (hdr_tok_t),
      .adm_req_t  (adm_req_t),
      .start_rec_t(start_rec_t)
  ) u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .trust_dscp   (trust_dscp),
      .default_prio (default_prio),
      .pcp_prio     (pcp_prio),
      .dscp_prio    (dscp_prio),
      .tc_mc_queue  (tc_mc_queue),
      .tok_valid    (tok_valid),
      .tok          (tok),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .start_push   (start_push),
      .start_rec    (start_rec)
  );

endmodule
