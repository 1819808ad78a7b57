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

  // Copies of the records declared inside krn_ingress
  localparam int unsigned CellByteBits = $clog2(Cfg.cell_bytes + 1);

  typedef struct packed {
    logic                first;
    logic [CellBits-1:0] data;
  } cell_entry_t;

  typedef struct packed {
    logic [LenBits-1:0]       len;
    logic [FrameCellBits-1:0] cells;
    logic                     bad;
    logic                     oversize;
    logic                     runt;
    logic                     overflow;
  } end_rec_t;

  typedef struct packed {
    logic                     cell0;
    logic                     cell1;
    logic [CellBits-1:0]      data;
    logic [CellByteBits-1:0]  bytes;
    logic                     ends;
    logic                     fault;
    logic [NumPorts-1:0]      dest;
    logic                     multicast;
    logic [2:0]               tc;
    logic [NumPrios-1:0][2:0] prio_group;
    logic [NumLossless-1:0]   lossless;
  } hdr_tok_t;

  typedef struct packed {
    logic                 requested;
    logic                 empty;
    logic [2:0]           prio;
    logic [QueueBits-1:0] queue_id;
    logic [2:0]           group;
    logic                 ect;
    logic [1:0]           vlans;
    logic [1:0]           ip_ver;
  } start_rec_t;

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
