// Ingress port

module krn_ingress
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter int unsigned Port = 0,
    parameter type cell_addr_t = logic,
    parameter type rx_user_t = logic,
    parameter type alloc_req_t = logic,
    parameter type alloc_rsp_t = logic,
    parameter type cell_wr_t = logic,
    parameter type rel_t = logic,
    parameter type adm_req_t = logic,
    parameter type adm_rsp_t = logic,
    parameter type charge_t = logic,
    parameter type frame_t = logic,
    parameter type ctrl_beat_t = logic
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        init_done,
    // Only the classification and group settings of the port are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  krn_port_cfg_t                               port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // receive stream
    input  logic             [  Cfg.port_data_bits-1:0] rx_tdata,
    input  logic             [Cfg.port_data_bits/8-1:0] rx_tkeep,
    input  logic                                        rx_tlast,
    input  logic                                        rx_tvalid,
    output logic                                        rx_tready,
    input  rx_user_t                                    rx_tuser,
    // MAC control frames
    output logic                                        ctrl_valid,
    output ctrl_beat_t                                  ctrl_beat,
    // admission
    output logic                                        adm_req_valid,
    output adm_req_t                                    adm_req,
    input  logic                                        adm_rsp_valid,
    input  adm_rsp_t                                    adm_rsp,
    output logic                                        charge_valid,
    output charge_t                                     charge,
    output logic             [krn_frame_cell_bits(Cfg)-1:0] queue_cells,
    output logic             [        Cfg.num_ports-1:0] queue_dest,
    output logic             [            QueueBits-1:0] queue_id,
    // allocation
    // The grant answers want in the same cycle and done is registered, so the loop the
    // linter reports through this struct exists only at signal level.
    /* verilator lint_off UNOPTFLAT */
    output alloc_req_t                                  alloc_req,
    /* verilator lint_on UNOPTFLAT */
    input  alloc_rsp_t                                  alloc_rsp,
    // cell writes
    output logic                                        cell_wr_valid,
    output cell_wr_t                                    cell_wr,
    // discard releases
    output logic                                        rel_urgent,
    output logic             [                     1:0] rel_valid,
    output rel_t             [                     1:0] rel,
    input  logic                                        rel_ready,
    // frame ends
    output logic                                        frame_valid,
    output frame_t                                      frame,
    input  logic                                        frame_ready,
    // counters
    output krn_ingress_evt_t                            evt,
    // admitted frames discarded at their end
    output logic                                        cancel_valid,
    output logic             [$clog2(Cfg.num_ports+1)-1:0] cancel_copies,
    output logic             [krn_frame_cell_bits(Cfg)-1:0] cancel_cells
);

  `include "krn_params.svh"

  // A frame's first cell waits about 14 cycles for its admission answer. The rest of the
  // depth absorbs allocator refusal runs at full port rate.
  localparam int unsigned CellFifoDepth = 32 / BeatsPerCell;
  localparam int unsigned RecordDepth = CellFifoDepth + 2;
  localparam int unsigned ChargeFrames = 2 ** $clog2(RecordDepth + 1);
  localparam int unsigned OwedBits = 4;

  // Internal records
  `include "krn_ingress_types.svh"

  // Receive side
  logic                                      cell_push;
  cell_entry_t                               cell_entry;
  logic                                      cell_room;
  logic                                      end_push;
  end_rec_t                                  end_rec;
  logic                                      tok_valid;
  hdr_tok_t                                  tok;
  logic                                      rx_frame;
  logic                                      ctrl_frame;
  logic                                      lost_bad;
  logic                                      lost_alloc;

  // Records
  logic                                      start_push;
  start_rec_t                                start_rec;
  logic                                      start_room;
  logic                                      start_valid;
  start_rec_t                                start_head;
  logic                                      start_pop;
  verdict_t                                  verdict_in;
  logic                                      verdict_room;
  logic                                      verdict_valid;
  verdict_t                                  verdict_head;
  logic                                      verdict_pop;
  logic                                      end_room;
  logic                                      end_valid;
  end_rec_t                                  end_head;
  logic                                      end_pop;
  logic                                      cell_valid;
  cell_entry_t                               cell_head;
  logic                                      cell_pop;
  logic        [$clog2(CellFifoDepth+1)-1:0] cell_count;
  logic        [  $clog2(RecordDepth+1)-1:0] start_count;
  logic        [  $clog2(RecordDepth+1)-1:0] verdict_count;
  logic        [  $clog2(RecordDepth+1)-1:0] end_count;

  // Writer side
  logic        [                        2:0] charge_group;
  logic        [                NumPorts-1:0] charge_dest;
  logic        [               QueueBits-1:0] charge_queue;
  logic                                      disc_bad;
  logic                                      disc_oversize;
  logic                                      disc_runt;
  logic                                      disc_empty;
  logic                                      disc_alloc;
  logic        [               OwedBits-1:0] bad_owed;
  logic        [               OwedBits-1:0] alloc_owed;
  logic        [               OwedBits-1:0] bad_total;
  logic        [               OwedBits-1:0] alloc_total;

  krn_ingress_rx #(
      .Cfg         (Cfg),
      .rx_user_t   (rx_user_t),
      .ctrl_beat_t (ctrl_beat_t),
      .cell_entry_t(cell_entry_t),
      .end_rec_t   (end_rec_t),
      .hdr_tok_t   (hdr_tok_t)
  ) u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .prio_group(port_cfg.prio_group),
      .lossless  (port_cfg.lossless),
      .rx_tdata  (rx_tdata),
      .rx_tkeep  (rx_tkeep),
      .rx_tlast  (rx_tlast),
      .rx_tvalid (rx_tvalid),
      .rx_tready (rx_tready),
      .rx_tuser  (rx_tuser),
      .ctrl_valid(ctrl_valid),
      .ctrl_beat (ctrl_beat),
      .cell_push (cell_push),
      .cell_entry(cell_entry),
      .cell_room (cell_room),
      .end_push  (end_push),
      .end_rec   (end_rec),
      .tok_valid (tok_valid),
      .tok       (tok),
      .rx_frame  (rx_frame),
      .ctrl_frame(ctrl_frame),
      .lost_bad  (lost_bad),
      .lost_alloc(lost_alloc)
  );

  krn_ingress_parse #(
      .Cfg        (Cfg),
      .hdr_tok_t  (hdr_tok_t),
      .adm_req_t  (adm_req_t),
      .start_rec_t(start_rec_t)
  ) u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .trust_dscp   (port_cfg.trust_dscp),
      .default_prio (port_cfg.default_prio),
      .pcp_prio     (port_cfg.pcp_prio),
      .dscp_prio    (port_cfg.dscp_prio),
      .tc_mc_queue  (port_cfg.tc_mc_queue),
      .tok_valid    (tok_valid),
      .tok          (tok),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .start_push   (start_push),
      .start_rec    (start_rec)
  );

  krn_ingress_cell_fifo #(
      .data_t(cell_entry_t),
      .Depth (CellFifoDepth)
  ) u_cells (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cell_push),
      .in_ready (cell_room),
      .in_data  (cell_entry),
      .out_valid(cell_valid),
      .out_ready(cell_pop),
      .out_data (cell_head),
      .count    (cell_count)
  );

  // Frame records, in frame order
  // Every queued record has a cell in the cell FIFO except the open frame, so the record
  // FIFOs never fill.
  krn_fifo #(
      .data_t(start_rec_t),
      .Depth (RecordDepth)
  ) u_starts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (start_push),
      .in_ready (start_room),
      .in_data  (start_rec),
      .out_valid(start_valid),
      .out_ready(start_pop),
      .out_data (start_head),
      .count    (start_count)
  );

  // Capture admission answers with their copy counts
  always_comb begin
    verdict_in.admit  = adm_rsp.admit && (adm_rsp.dest != '0);
    verdict_in.dest   = adm_rsp.dest;
    verdict_in.mark   = adm_rsp.mark;
    verdict_in.copies = CopyBits'($countones(adm_rsp.dest));
  end

  krn_fifo #(
      .data_t(verdict_t),
      .Depth (RecordDepth)
  ) u_verdicts (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (adm_rsp_valid),
      .in_ready (verdict_room),
      .in_data  (verdict_in),
      .out_valid(verdict_valid),
      .out_ready(verdict_pop),
      .out_data (verdict_head),
      .count    (verdict_count)
  );

  krn_fifo #(
      .data_t(end_rec_t),
      .Depth (RecordDepth)
  ) u_ends (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (end_push),
      .in_ready (end_room),
      .in_data  (end_rec),
      .out_valid(end_valid),
      .out_ready(end_pop),
      .out_data (end_head),
      .count    (end_count)
  );

  krn_ingress_writer #(
      .Cfg         (Cfg),
      .Port        (Port),
      .cell_addr_t (cell_addr_t),
      .alloc_req_t (alloc_req_t),
      .alloc_rsp_t (alloc_rsp_t),
      .cell_wr_t   (cell_wr_t),
      .rel_t       (rel_t),
      .frame_t     (frame_t),
      .cell_entry_t(cell_entry_t),
      .start_rec_t (start_rec_t),
      .verdict_t   (verdict_t),
      .end_rec_t   (end_rec_t)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cell_valid   (cell_valid),
      .cell_head    (cell_head),
      .cell_pop     (cell_pop),
      .start_valid  (start_valid),
      .start_head   (start_head),
      .start_pop    (start_pop),
      .verdict_valid(verdict_valid),
      .verdict_head (verdict_head),
      .verdict_pop  (verdict_pop),
      .end_valid    (end_valid),
      .end_head     (end_head),
      .end_pop      (end_pop),
      .alloc_req    (alloc_req),
      .alloc_rsp    (alloc_rsp),
      .cell_wr_valid(cell_wr_valid),
      .cell_wr      (cell_wr),
      .charge_valid (charge_valid),
      .charge_group (charge_group),
      .charge_dest  (charge_dest),
      .charge_queue (charge_queue),
      .rel_urgent   (rel_urgent),
      .rel_valid    (rel_valid),
      .rel          (rel),
      .rel_ready    (rel_ready),
      .frame_valid  (frame_valid),
      .frame        (frame),
      .frame_ready  (frame_ready),
      .disc_bad     (disc_bad),
      .disc_oversize(disc_oversize),
      .disc_runt    (disc_runt),
      .disc_empty   (disc_empty),
      .disc_alloc   (disc_alloc),
      .cancel_valid (cancel_valid),
      .cancel_copies(cancel_copies),
      .cancel_cells (cancel_cells)
  );

  // Charge the queue depth as cells enter the cell FIFO
  krn_ingress_qcharge #(
      .Cfg        (Cfg),
      .Frames     (ChargeFrames),
      .start_rec_t(start_rec_t),
      .verdict_t  (verdict_t)
  ) u_qcharge (
      .clk         (clk),
      .rst_n       (rst_n),
      .cell_push   (cell_push),
      .cell_first  (cell_entry.first),
      .start_push  (start_push),
      .start_rec   (start_rec),
      .verdict_push(adm_rsp_valid),
      .verdict_in  (verdict_in),
      .charge_cells(queue_cells),
      .charge_dest (queue_dest),
      .charge_queue(queue_id)
  );

  assign charge.group    = charge_group;
  assign charge.dest     = charge_dest;
  assign charge.queue_id = charge_queue;

  // Count the stream bytes of each received frame
  // Every frame that starts with a start-of-frame beat and ends with an accepted last beat is
  // counted, control frames and discarded frames included. Longer frames saturate the count.
  localparam int unsigned RxByteBits = 14;
  localparam int unsigned RxBeatBits = $clog2(Cfg.port_data_bits / 8 + 1);

  logic                  rx_beat_valid;
  logic                  rx_beat_sof;
  logic                  rx_beat_last;
  logic [RxBeatBits-1:0] rx_beat_bytes;
  logic                  rx_open;
  logic [RxByteBits-1:0] rx_byte_count;
  logic [RxByteBits:0]   rx_byte_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_valid <= 1'b0;
      rx_beat_sof   <= 1'b0;
      rx_beat_last  <= 1'b0;
      rx_beat_bytes <= '0;
    end else begin
      rx_beat_valid <= rx_tvalid && rx_tready;
      rx_beat_sof   <= rx_tuser.sof;
      rx_beat_last  <= rx_tlast;
      rx_beat_bytes <= RxBeatBits'($countones(rx_tkeep));
    end
  end

  assign rx_byte_sum = (rx_beat_sof ? '0 : (RxByteBits + 1)'(rx_byte_count))
      + (RxByteBits + 1)'(rx_beat_bytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open       <= 1'b0;
      rx_byte_count <= '0;
    end else if (rx_beat_valid) begin
      rx_open       <= (rx_beat_sof || rx_open) && !rx_beat_last;
      rx_byte_count <= rx_byte_sum[RxByteBits] ? '1 : rx_byte_sum[RxByteBits-1:0];
    end
  end

  // Merge frame events into one pulse per count
  // Frames lost before their first cell was queued are counted in a cycle the writer leaves free.
  assign bad_total = bad_owed + OwedBits'(lost_bad);
  assign alloc_total = alloc_owed + OwedBits'(lost_alloc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_owed   <= '0;
      alloc_owed <= '0;
      evt        <= '0;
    end else begin
      bad_owed          <= bad_total - OwedBits'(!disc_bad && (bad_total != '0));
      alloc_owed        <= alloc_total - OwedBits'(!disc_alloc && (alloc_total != '0));
      evt.rx_frame      <= rx_frame;
      evt.ctrl_frame    <= ctrl_frame;
      evt.disc_bad      <= disc_bad || (bad_total != '0);
      evt.disc_oversize <= disc_oversize;
      evt.disc_runt     <= disc_runt;
      evt.disc_empty    <= disc_empty;
      evt.disc_alloc    <= disc_alloc || (alloc_total != '0);
      evt.rx_end        <= rx_beat_valid && rx_beat_last && (rx_beat_sof || rx_open);
      evt.rx_bytes      <= rx_byte_sum[RxByteBits] ? '1 : rx_byte_sum[RxByteBits-1:0];
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_start_room;
    @(posedge clk) disable iff (!rst_n) start_push |-> start_room;
  endproperty
  property p_verdict_room;
    @(posedge clk) disable iff (!rst_n) adm_rsp_valid |-> verdict_room;
  endproperty
  property p_end_room;
    @(posedge clk) disable iff (!rst_n) end_push |-> end_room;
  endproperty
  property p_cell_after_beat;
    @(posedge clk) disable iff (!rst_n) cell_push |-> $past(rx_tvalid && rx_tready, 2);
  endproperty
  property p_owed_bounded;
    @(posedge clk) disable iff (!rst_n) (bad_owed != '1) && (alloc_owed != '1);
  endproperty
  property p_no_cell_before_init;
    @(posedge clk) disable iff (!rst_n) !init_done |-> !cell_wr_valid;
  endproperty
  property p_starts_follow_cells;
    @(posedge clk) disable iff (!rst_n) 32'(start_count) <= 32'(cell_count);
  endproperty
  property p_verdicts_follow_starts;
    @(posedge clk) disable iff (!rst_n) verdict_count <= start_count;
  endproperty
  property p_ends_follow_cells;
    @(posedge clk) disable iff (!rst_n) 32'(end_count) <= 32'(cell_count) + 1;
  endproperty
  property p_admit_has_no_reason;
    @(posedge clk) disable iff (!rst_n)
      adm_rsp_valid && adm_rsp.admit |-> (adm_rsp.reason == DropNone);
  endproperty
  a_starts_follow_cells :
  assert property (p_starts_follow_cells);
  a_verdicts_follow_starts :
  assert property (p_verdicts_follow_starts);
  a_ends_follow_cells :
  assert property (p_ends_follow_cells);
  a_admit_has_no_reason :
  assert property (p_admit_has_no_reason);
  a_start_room :
  assert property (p_start_room);
  a_verdict_room :
  assert property (p_verdict_room);
  a_end_room :
  assert property (p_end_room);
  a_cell_after_beat :
  assert property (p_cell_after_beat);
  a_owed_bounded :
  assert property (p_owed_bounded);
  a_no_cell_before_init :
  assert property (p_no_cell_before_init);
`endif

endmodule
