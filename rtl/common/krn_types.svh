// Unit boundary types

// cell address, bank in the low bits
typedef struct packed {
  logic [RowBits-1:0]  row;
  logic [BankBits-1:0] bank;
} cell_addr_t;

// receive tuser layout
typedef struct packed {
  logic [NumPorts-1:0] dest;
  logic [2:0]          tc;
  logic                bad;
  logic                sof;
} rx_user_t;

// frame descriptor
typedef struct packed {
  cell_addr_t           cell0;
  cell_addr_t           cell1;
  logic [LenBits-1:0]   len;
  logic [2:0]           prio;
  logic [QueueBits-1:0] queue_id;
  logic [2:0]           group;
  logic                 mark;
  logic                 ect;
  logic [1:0]           vlans;
  logic [1:0]           ip_ver;
  logic [CopyBits-1:0]  copies;
} desc_t;

// ingress to cell allocator
typedef struct packed {
  logic want;
  logic done;
} alloc_req_t;

typedef struct packed {
  logic       grant;
  cell_addr_t addr;
} alloc_rsp_t;

// ingress to cell buffer
typedef struct packed {
  cell_addr_t          addr;
  logic [CellBits-1:0] data;
  logic                link_valid;
  cell_addr_t          link_addr;
} cell_wr_t;

// cell release, from ingress discards and egress sends
typedef struct packed {
  cell_addr_t           addr;
  logic [PortBits-1:0]  iport;
  logic [2:0]           group;
  logic [CopyBits-1:0]  copies;
  logic                 discard;
  logic [QueueBits-1:0] queue_id;
} rel_t;

// cell freed, to admission
typedef struct packed {
  logic [PortBits-1:0] iport;
  logic [2:0]          group;
} free_evt_t;

// one bank read
typedef struct packed {
  logic [RowBits-1:0] row;
} bank_rd_req_t;

typedef struct packed {
  logic [CellBits-1:0] data;
  cell_addr_t          link;
} bank_rd_rsp_t;

// admission request at a frame's first or second cell
typedef struct packed {
  logic [2:0]           group;
  logic                 lossless;
  logic [2:0]           prio;
  logic [QueueBits-1:0] queue_id;
  logic [NumPorts-1:0]  dest;
  logic                 ect;
  logic                 ce;
} adm_req_t;

typedef struct packed {
  logic                admit;
  krn_pkg::krn_drop_e  reason;
  logic [NumPorts-1:0] dest;
  logic [NumPorts-1:0] mark;
} adm_rsp_t;

// per-queue admission outcomes of one frame, by destination
typedef struct packed {
  logic [QueueBits-1:0] queue_id;
  logic [NumPorts-1:0]  mark;
  logic [NumPorts-1:0]  wred_drop;
  logic [NumPorts-1:0]  pfc_drop;
} adm_qevt_t;

// cell charge, one per written cell, with the admitted copies of its frame
typedef struct packed {
  logic [2:0]           group;
  logic [NumPorts-1:0]  dest;
  logic [QueueBits-1:0] queue_id;
} charge_t;

// a frame that passed its checks, ingress to replicator
typedef struct packed {
  desc_t                    desc;
  logic [NumPorts-1:0]      dest;
  logic [NumPorts-1:0]      mark;
  logic [FrameCellBits-1:0] cells;
} frame_t;

// one enqueue, replicator to queue manager
typedef struct packed {
  logic [PortBits-1:0] eport;
  desc_t               desc;
} enq_t;

// pop, scheduler to queue manager
typedef struct packed {
  logic [QueueBits-1:0] queue_id;
} pop_req_t;

typedef struct packed {
  logic [PortBits-1:0] iport;
  desc_t               desc;
} pop_rsp_t;

// frame entering a port's read window
typedef struct packed {
  desc_t desc;
} rd_frame_t;

// reassembled beat, read engine to egress
typedef struct packed {
  logic [DataBits-1:0] data;
  logic [KeepBits-1:0] keep;
  logic                last;
  logic                cell_end;
  cell_addr_t          cell_addr;
} rd_beat_t;

// head frame state, read engine to egress
typedef struct packed {
  logic                     head_valid;
  logic [FrameCellBits-1:0] head_cells;
  logic                     head_all;
} rd_stat_t;

// MAC control frame beat, ingress to PFC control
typedef struct packed {
  logic [DataBits-1:0] data;
  logic [KeepBits-1:0] keep;
  logic                last;
  logic                bad;
} ctrl_beat_t;

// PFC frame contents, taken by egress when the frame starts
typedef struct packed {
  logic [krn_pkg::NumPrios-1:0]       class_enable;
  logic [krn_pkg::NumPrios-1:0][15:0] pause_time;
} pfc_frame_t;
