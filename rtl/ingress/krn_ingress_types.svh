// Ingress internal records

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

typedef struct packed {
  logic                admit;
  logic [NumPorts-1:0] dest;
  logic [NumPorts-1:0] mark;
  logic [CopyBits-1:0] copies;
} verdict_t;
