// Queue manager descriptor pool

module krn_qm_pool
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type desc_t = logic,
    localparam int unsigned IndexBits = krn_clog2(Cfg.descs_per_port),
    localparam int unsigned StampBits = Cfg.stamp_bits,
    localparam int unsigned LenBits = krn_len_bits(Cfg),
    localparam int unsigned CountBits = $clog2(Cfg.descs_per_port + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // allocation and descriptor write
    output logic                  enq_ready,
    input  logic                  enq_fire,
    input  desc_t                 enq_desc,
    output logic  [IndexBits-1:0] enq_index,
    // next-but-one link write
    input  logic                  link_wr_valid,
    input  logic  [IndexBits-1:0] link_wr_index,
    input  logic  [IndexBits-1:0] link_wr_next,
    input  logic  [StampBits-1:0] link_wr_stamp,
    input  logic  [  LenBits-1:0] link_wr_len,
    // pop read, one cycle, frees the entry
    input  logic                  rd_valid,
    input  logic  [IndexBits-1:0] rd_index,
    output desc_t                 rd_desc,
    output logic  [IndexBits-1:0] rd_next,
    output logic  [StampBits-1:0] rd_stamp,
    output logic  [  LenBits-1:0] rd_next_len,
    output logic  [CountBits-1:0] desc_free
);

  localparam int unsigned Depth = Cfg.descs_per_port;
  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountBits = $clog2(PrefetchDepth + 1);
  localparam int unsigned PrefetchTarget = 3;

  typedef struct packed {
    logic [IndexBits-1:0] index;
    logic [StampBits-1:0] stamp;
    logic [LenBits-1:0]   len;
  } link_t;

  link_t                         link_rd;
  logic  [        CountBits-1:0] fresh_next;
  logic                          fresh_avail;
  logic  [        IndexBits-1:0] recycle_wr_ptr;
  logic  [        IndexBits-1:0] recycle_rd_ptr;
  logic  [        CountBits-1:0] recycle_count;
  logic                          recycle_rd;
  logic  [        IndexBits-1:0] recycle_data;
  logic                          recycle_inflight;
  logic                          prefetch_push;
  logic  [        IndexBits-1:0] prefetch_data;
  logic                          prefetch_in_ready;
  logic  [PrefetchCountBits-1:0] prefetch_count;

  // Descriptor and link RAMs
  krn_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(desc_t))
  ) u_desc_ram (
      .clk    (clk),
      .wr_en  (enq_fire),
      .wr_addr(enq_index),
      .wr_data(enq_desc),
      .rd_en  (rd_valid),
      .rd_addr(rd_index),
      .rd_data(rd_desc)
  );

  krn_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(link_t))
  ) u_link_ram (
      .clk    (clk),
      .wr_en  (link_wr_valid),
      .wr_addr(link_wr_index),
      .wr_data({link_wr_next, link_wr_stamp, link_wr_len}),
      .rd_en  (rd_valid),
      .rd_addr(rd_index),
      .rd_data(link_rd)
  );

  assign rd_next = link_rd.index;
  assign rd_stamp = link_rd.stamp;
  assign rd_next_len = link_rd.len;

  // Freed indices wait in a RAM FIFO
  krn_ram_1r1w #(
      .Depth(Depth),
      .Width(IndexBits)
  ) u_recycle_ram (
      .clk    (clk),
      .wr_en  (rd_valid),
      .wr_addr(recycle_wr_ptr),
      .wr_data(rd_index),
      .rd_en  (recycle_rd),
      .rd_addr(recycle_rd_ptr),
      .rd_data(recycle_data)
  );

  // Hand out never-used indices first, so reset needs no list fill
  assign fresh_avail = (fresh_next < CountBits'(Depth));
  assign recycle_rd = !fresh_avail && (recycle_count != '0) &&
                      ((prefetch_count + PrefetchCountBits'(recycle_inflight)) <
                       PrefetchCountBits'(PrefetchTarget));
  assign prefetch_push = recycle_inflight ||
                         (fresh_avail && (prefetch_count < PrefetchCountBits'(PrefetchTarget)));
  assign prefetch_data = recycle_inflight ? recycle_data : IndexBits'(fresh_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next       <= '0;
      recycle_wr_ptr   <= '0;
      recycle_rd_ptr   <= '0;
      recycle_count    <= '0;
      recycle_inflight <= 1'b0;
      desc_free        <= CountBits'(Depth);
    end else begin
      if (prefetch_push && !recycle_inflight) begin
        fresh_next <= fresh_next + 1'b1;
      end
      if (rd_valid) begin
        recycle_wr_ptr <= (recycle_wr_ptr == IndexBits'(Depth - 1)) ? '0 : recycle_wr_ptr + 1'b1;
      end
      if (recycle_rd) begin
        recycle_rd_ptr <= (recycle_rd_ptr == IndexBits'(Depth - 1)) ? '0 : recycle_rd_ptr + 1'b1;
      end
      recycle_count    <= recycle_count + CountBits'(rd_valid) - CountBits'(recycle_rd);
      recycle_inflight <= recycle_rd;
      desc_free        <= desc_free + CountBits'(rd_valid) - CountBits'(enq_fire);
    end
  end

  // Ready indices
  krn_fifo #(
      .data_t(logic [IndexBits-1:0]),
      .Depth (PrefetchDepth)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (prefetch_push),
      .in_ready (prefetch_in_ready),
      .in_data  (prefetch_data),
      .out_valid(enq_ready),
      .out_ready(enq_fire),
      .out_data (enq_index),
      .count    (prefetch_count)
  );

`ifndef SYNTHESIS
  // Checks
  property p_enq_has_index;
    @(posedge clk) disable iff (!rst_n) enq_fire |-> enq_ready;
  endproperty
  property p_prefetch_room;
    @(posedge clk) disable iff (!rst_n) prefetch_push |-> prefetch_in_ready;
  endproperty
  property p_free_bounded;
    @(posedge clk) disable iff (!rst_n) desc_free <= CountBits'(Depth);
  endproperty
  property p_recycle_bounded;
    @(posedge clk) disable iff (!rst_n) recycle_count <= CountBits'(Depth);
  endproperty
  property p_link_not_read_same_cycle;
    @(posedge clk) disable iff (!rst_n) (link_wr_valid && rd_valid) |-> (link_wr_index != rd_index);
  endproperty
  a_enq_has_index :
  assert property (p_enq_has_index);
  a_prefetch_room :
  assert property (p_prefetch_room);
  a_free_bounded :
  assert property (p_free_bounded);
  a_recycle_bounded :
  assert property (p_recycle_bounded);
  a_link_not_read_same_cycle :
  assert property (p_link_not_read_same_cycle);
`endif

endmodule
