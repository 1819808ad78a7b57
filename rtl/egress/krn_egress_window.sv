// Egress in-flight window

module krn_egress_window
  import krn_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge,
    parameter type entry_t = logic,
    localparam int unsigned CountBits = krn_window_count_bits(Cfg)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // arrivals, copy ahead of pop in one cycle
    input  logic                   copy_valid,
    input  entry_t                 copy_entry,
    input  logic                   pop_valid,
    input  entry_t                 pop_entry,
    // frames handed to the read engine
    output logic                   send_valid,
    output entry_t                 send_entry,
    input  logic                   send_ready,
    // head at the gate
    output logic                   head_valid,
    output entry_t                 head_entry,
    input  logic                   head_take,
    output logic   [CountBits-1:0] free
);

  localparam int unsigned Frames = Cfg.window_frames;
  localparam int unsigned PtrBits = krn_clog2(Frames);

  entry_t [   Frames-1:0] store;
  logic   [  PtrBits-1:0] wr_ptr;
  logic   [  PtrBits-1:0] send_ptr;
  logic   [  PtrBits-1:0] head_ptr;
  logic   [CountBits-1:0] unsent;
  logic   [CountBits-1:0] sent;
  logic   [CountBits-1:0] arrivals;
  logic                   send_fire;

  // Pointers wrap by overflow, so the window must be a power of two.
  if ((Frames & (Frames - 1)) != 0) begin : g_size_check
    $error("window_frames must be a power of two");
  end

  assign arrivals   = CountBits'(copy_valid) + CountBits'(pop_valid);
  assign send_valid = unsent != '0;
  assign send_entry = store[send_ptr];
  assign send_fire  = send_valid && send_ready;
  assign head_valid = sent != '0;
  assign head_entry = store[head_ptr];

  // write arrivals in order
  always_ff @(posedge clk) begin
    if (copy_valid) begin
      store[wr_ptr] <= copy_entry;
    end
    if (pop_valid) begin
      store[wr_ptr+PtrBits'(copy_valid)] <= pop_entry;
    end
  end

  // pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr   <= '0;
      send_ptr <= '0;
      head_ptr <= '0;
      unsent   <= '0;
      sent     <= '0;
      free     <= CountBits'(Frames);
    end else begin
      wr_ptr   <= wr_ptr + PtrBits'(arrivals);
      send_ptr <= send_ptr + PtrBits'(send_fire);
      head_ptr <= head_ptr + PtrBits'(head_take);
      unsent   <= unsent + arrivals - CountBits'(send_fire);
      sent     <= sent + CountBits'(send_fire) - CountBits'(head_take);
      free     <= free - arrivals + CountBits'(head_take);
    end
  end

`ifndef SYNTHESIS
  // checks
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) arrivals <= free;
  endproperty
  property p_take_sent;
    @(posedge clk) disable iff (!rst_n) head_take |-> head_valid;
  endproperty
  property p_free_matches;
    @(posedge clk) disable iff (!rst_n) (free + sent + unsent) == CountBits'(Frames);
  endproperty
  property p_send_stable;
    @(posedge clk) disable iff (!rst_n)
      send_valid && !send_ready |=> send_valid && (send_entry == $past(
        send_entry
    ));
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
  a_take_sent :
  assert property (p_take_sent);
  a_free_matches :
  assert property (p_free_matches);
  a_send_stable :
  assert property (p_send_stable);
`endif

endmodule
