// Ingress receive and cell assembly

module krn_ingress_rx
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type rx_user_t = logic,
    parameter type ctrl_beat_t = logic,
    parameter type cell_entry_t = logic,
    parameter type end_rec_t = logic,
    parameter type hdr_tok_t = logic
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        init_done,
    // group settings, taken for each frame as they were at its first beat
    input  logic        [            NumPrios-1:0][2:0] prio_group,
    input  logic        [         NumLossless-1:0]      lossless,
    // receive stream
    input  logic        [  Cfg.port_data_bits-1:0]      rx_tdata,
    input  logic        [Cfg.port_data_bits/8-1:0]      rx_tkeep,
    input  logic                                        rx_tlast,
    input  logic                                        rx_tvalid,
    output logic                                        rx_tready,
    input  rx_user_t                                    rx_tuser,
    // MAC control frames
    output logic                                        ctrl_valid,
    output ctrl_beat_t                                  ctrl_beat,
    // cells
    output logic                                        cell_push,
    output cell_entry_t                                 cell_entry,
    input  logic                                        cell_room,
    // frame ends
    output logic                                        end_push,
    output end_rec_t                                    end_rec,
    // header tokens
    output logic                                        tok_valid,
    output hdr_tok_t                                    tok,
    // frame events
    output logic                                        rx_frame,
    output logic                                        ctrl_frame,
    output logic                                        lost_bad,
    output logic                                        lost_alloc
);

  `include "krn_params.svh"

  localparam int unsigned BeatByteBits = $clog2(KeepBits + 1);
  localparam int unsigned IndexBits = krn_clog2(BeatsPerCell);
  localparam int unsigned CellByteBits = $clog2(Cfg.cell_bytes + 1);
  localparam int unsigned MinStreamBytes = 60;
  localparam logic [15:0] EtherTypeControl = 16'h8808;

  typedef enum logic [1:0] {
    RxIdle,
    RxData,
    RxDrop,
    RxCtrl
  } rx_state_e;

  // Input register
  logic                                in_ready;
  logic                                s0_valid;
  logic       [     DataBits-1:0]      s0_data;
  logic       [     KeepBits-1:0]      s0_keep;
  logic                                s0_last;
  rx_user_t                            s0_user;

  // Group settings beside the beat
  logic       [     NumPrios-1:0][2:0] s0_prio_group;
  logic       [  NumLossless-1:0]      s0_lossless;
  logic       [     NumPrios-1:0][2:0] s1_prio_group;
  logic       [  NumLossless-1:0]      s1_lossless;

  // Decoded beat
  logic                                s1_valid;
  logic       [     DataBits-1:0]      s1_data;
  logic       [     KeepBits-1:0]      s1_keep;
  logic                                s1_last;
  rx_user_t                            s1_user;
  logic       [ BeatByteBits-1:0]      s1_bytes;
  logic                                s1_ctrl;
  logic                                s1_multicast;

  // Frame state
  rx_state_e                           state;
  logic       [      LenBits-1:0]      len;
  logic       [FrameCellBits-1:0]      cells;
  logic       [    IndexBits-1:0]      index;
  logic       [     NumPorts-1:0]      frame_dest;
  logic                                frame_multicast;
  logic       [              2:0]      frame_tc;
  logic       [     NumPrios-1:0][2:0] frame_prio_group;
  logic       [  NumLossless-1:0]      frame_lossless;

  // Beat handling
  logic                                sof_beat;
  logic                                new_frame;
  logic                                data_beat;
  logic       [      LenBits-1:0]      base_len;
  logic       [FrameCellBits-1:0]      base_cells;
  logic       [    IndexBits-1:0]      base_index;
  logic       [        LenBits:0]      len_sum;
  logic                                over;
  logic                                cell_done;
  logic                                cell_try;
  logic                                overflow;
  logic       [     CellBits-1:0]      cell_data;
  rx_state_e                           data_next;

  // Frame end records
  logic                                cut;
  logic                                cut_valid;
  end_rec_t                            cut_rec;
  logic                                new_valid;
  end_rec_t                            new_rec;
  logic                                pend_valid;
  end_rec_t                            pend_rec;

  // Control frame hold
  logic                                ctrl_in;
  logic                                ctrl_cut;
  logic                                hold_valid;
  ctrl_beat_t                          hold;

  assign rx_tready = in_ready;

  // Register the receive beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready <= 1'b0;
      s0_valid <= 1'b0;
    end else begin
      in_ready <= init_done;
      s0_valid <= rx_tvalid && in_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_tvalid && in_ready) begin
      s0_data <= rx_tdata;
      s0_keep <= rx_tkeep;
      s0_last <= rx_tlast;
      s0_user <= rx_tuser;
    end
  end

  // Delay the group settings by the two beat stages
  // A frame takes the map in force at its first beat on rx_tdata, which reaches s1 two
  // cycles later, so the settings travel beside the beat to the cycle they are taken in.
  always_ff @(posedge clk) begin
    s0_prio_group <= prio_group;
    s0_lossless   <= lossless;
    s1_prio_group <= s0_prio_group;
    s1_lossless   <= s0_lossless;
  end

  // Count bytes and spot control frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_data      <= s0_data;
      s1_keep      <= s0_keep;
      s1_last      <= s0_last;
      s1_user      <= s0_user;
      s1_bytes     <= BeatByteBits'($countones(s0_keep));
      s1_ctrl      <= s0_keep[13] && ({s0_data[12*8+:8], s0_data[13*8+:8]} == EtherTypeControl);
      s1_multicast <= |(s0_user.dest & (s0_user.dest - 1'b1));
    end
  end

  // Classify the beat
  assign sof_beat   = s1_valid && s1_user.sof;
  assign new_frame  = sof_beat && !s1_ctrl;
  assign data_beat  = new_frame || (s1_valid && !s1_user.sof && (state == RxData));
  assign base_len   = new_frame ? '0 : len;
  assign base_cells = new_frame ? '0 : cells;
  assign base_index = new_frame ? '0 : index;
  assign len_sum    = (LenBits + 1)'(base_len) + (LenBits + 1)'(s1_bytes);
  assign over       = (len_sum > (LenBits + 1)'(MaxStreamBytes));
  assign cell_done  = s1_last || (base_index == IndexBits'(BeatsPerCell - 1));
  assign cell_try   = data_beat && !over && cell_done;
  assign cell_push  = cell_try && cell_room;
  assign overflow   = cell_try && !cell_room;

  // Assemble the cell
  if (BeatsPerCell == 1) begin : g_wide
    assign cell_data = s1_data;
  end else begin : g_narrow
    logic [BeatsPerCell-1:0][DataBits-1:0] cell_buf;

    always_ff @(posedge clk) begin
      if (data_beat) begin
        cell_buf[base_index] <= s1_data;
      end
    end

    always_comb begin
      for (int unsigned beat = 0; beat < BeatsPerCell; beat++) begin
        cell_data[beat*DataBits+:DataBits] = (IndexBits'(beat) == base_index) ? s1_data :
            cell_buf[beat];
      end
    end
  end

  assign cell_entry.first = (base_cells == '0);
  assign cell_entry.data  = cell_data;

  // Next state of a data frame
  always_comb begin
    if (over || overflow) begin
      data_next = s1_last ? RxIdle : RxDrop;
    end else begin
      data_next = s1_last ? RxIdle : RxData;
    end
  end

  // Track the frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RxIdle;
      len   <= '0;
      cells <= '0;
      index <= '0;
    end else if (s1_valid) begin
      if (sof_beat && s1_ctrl) begin
        state <= s1_last ? RxIdle : RxCtrl;
      end else if (data_beat) begin
        state <= data_next;
        len   <= len_sum[LenBits-1:0];
        cells <= base_cells + FrameCellBits'(cell_push);
        index <= cell_done ? '0 : base_index + 1'b1;
      end else if (s1_last && (state != RxData)) begin
        state <= RxIdle;
      end
    end
  end

  // Latch the frame settings at its first beat
  always_ff @(posedge clk) begin
    if (new_frame) begin
      frame_dest       <= s1_user.dest;
      frame_multicast  <= s1_multicast;
      frame_tc         <= s1_user.tc;
      frame_prio_group <= s1_prio_group;
      frame_lossless   <= s1_lossless;
    end
  end

  // Close a data frame cut by a new start of frame
  assign cut              = sof_beat && (state == RxData);
  assign cut_valid        = cut && (cells != '0);
  assign cut_rec.len      = len;
  assign cut_rec.cells    = cells;
  assign cut_rec.bad      = 1'b1;
  assign cut_rec.oversize = 1'b0;
  assign cut_rec.runt     = 1'b0;
  assign cut_rec.overflow = 1'b0;

  // Close a data frame at its end or at a discard
  always_comb begin
    new_valid        = 1'b0;
    new_rec.len      = len_sum[LenBits-1:0];
    new_rec.cells    = base_cells;
    new_rec.bad      = 1'b0;
    new_rec.oversize = 1'b0;
    new_rec.runt     = 1'b0;
    new_rec.overflow = 1'b0;
    if (data_beat && over) begin
      new_valid        = 1'b1;
      new_rec.oversize = 1'b1;
    end else if (overflow) begin
      new_valid        = (base_cells != '0);
      new_rec.overflow = 1'b1;
    end else if (cell_push && s1_last) begin
      new_valid     = 1'b1;
      new_rec.cells = base_cells + 1'b1;
      new_rec.bad   = s1_user.bad;
      new_rec.runt  = !s1_user.bad && (len_sum < (LenBits + 1)'(MinStreamBytes));
    end
  end

  // Send the records in order, one per cycle
  // A cut and a one-beat frame can end together, so the later record waits in pend_rec.
  always_comb begin
    if (pend_valid) begin
      end_push = 1'b1;
      end_rec  = pend_rec;
    end else begin
      end_push = cut_valid || new_valid;
      end_rec  = cut_valid ? cut_rec : new_rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else begin
      pend_valid <= pend_valid ? (cut_valid || new_valid) : (cut_valid && new_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (pend_valid && cut_valid) begin
      pend_rec <= cut_rec;
    end else begin
      pend_rec <= new_rec;
    end
  end

  // Send header tokens to the classifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid <= 1'b0;
    end else begin
      tok_valid <= sof_beat || (cell_push && (base_cells == '0)) ||
          ((cell_push || overflow) && (base_cells == FrameCellBits'(1)));
    end
  end

  always_ff @(posedge clk) begin
    tok.cell0 <= cell_push && (base_cells == '0);
    tok.cell1 <= !sof_beat && (cell_push || overflow) && (base_cells == FrameCellBits'(1));
    tok.data <= cell_data;
    tok.bytes      <= (base_cells == '0) ? CellByteBits'(len_sum) :
        CellByteBits'(len_sum - (LenBits + 1)'(Cfg.cell_bytes));
    tok.ends <= s1_last;
    tok.fault <= s1_user.bad || (len_sum < (LenBits + 1)'(MinStreamBytes));
    tok.dest <= new_frame ? s1_user.dest : frame_dest;
    tok.multicast <= new_frame ? s1_multicast : frame_multicast;
    tok.tc <= new_frame ? s1_user.tc : frame_tc;
    tok.prio_group <= new_frame ? s1_prio_group : frame_prio_group;
    tok.lossless <= new_frame ? s1_lossless : frame_lossless;
  end

  // Pass control frames on, one beat late
  // The hold lets a control frame cut by a new start of frame end with a bad last beat.
  assign ctrl_in  = s1_valid && ((sof_beat && s1_ctrl) || (!s1_user.sof && (state == RxCtrl)));
  assign ctrl_cut = sof_beat && (state == RxCtrl);

  always_comb begin
    ctrl_valid     = hold_valid && (hold.last || ctrl_in || ctrl_cut);
    ctrl_beat      = hold;
    ctrl_beat.last = hold.last || ctrl_cut;
    ctrl_beat.bad  = hold.bad || ctrl_cut;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (ctrl_in) begin
      hold_valid <= 1'b1;
    end else if (ctrl_valid) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_in) begin
      hold.data <= s1_data;
      hold.keep <= s1_keep;
      hold.last <= s1_last;
      hold.bad  <= s1_last && s1_user.bad;
    end
  end

  // Report frames
  assign rx_frame   = sof_beat;
  assign ctrl_frame = sof_beat && s1_ctrl;
  assign lost_bad   = cut && (cells == '0);
  assign lost_alloc = overflow && (base_cells == '0);

`ifndef SYNTHESIS
  // checks
  property p_ready_holds;
    @(posedge clk) disable iff (!rst_n) rx_tready |=> rx_tready;
  endproperty
  property p_no_third_record;
    @(posedge clk) disable iff (!rst_n) pend_valid |-> !(cut_valid && new_valid);
  endproperty
  property p_cells_bounded;
    @(posedge clk) disable iff (!rst_n) 32'(cells) <= MaxFrameCells;
  endproperty
  property p_ctrl_hold_in_frame;
    @(posedge clk) disable iff (!rst_n) (state == RxCtrl) |-> hold_valid;
  endproperty
  a_ready_holds :
  assert property (p_ready_holds);
  a_no_third_record :
  assert property (p_no_third_record);
  a_cells_bounded :
  assert property (p_cells_bounded);
  a_ctrl_hold_in_frame :
  assert property (p_ctrl_hold_in_frame);
`endif

endmodule
