// Queue depths of one egress port

module krn_adm_queue
  import krn_pkg::*;
#(
    parameter krn_cfg_t    Cfg         = KrnCfgLarge,
    parameter int unsigned PortIndex   = 0,
    parameter int unsigned CancelBits  = 8
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic [    NumQueues-1:0][              ThreshBits-1:0] queue_limit,
    // registered cell charges of every ingress port, on the kept copies of a frame
    input  logic [Cfg.num_ports-1:0][              CancelBits-1:0] charge_cells,
    input  logic [Cfg.num_ports-1:0][           Cfg.num_ports-1:0] charge_dest,
    input  logic [Cfg.num_ports-1:0][               QueueBits-1:0] charge_queue,
    // registered cells of discarded admitted frames
    input  logic [Cfg.num_ports-1:0][              CancelBits-1:0] cancel_cells,
    input  logic [Cfg.num_ports-1:0][           Cfg.num_ports-1:0] cancel_dest,
    input  logic [Cfg.num_ports-1:0][               QueueBits-1:0] cancel_queue,
    // registered release lanes of this egress port
    input  logic [              1:0]                               deq_valid,
    input  logic [              1:0][               QueueBits-1:0] deq_queue,
    // depth and limit state
    output logic [    NumQueues-1:0][              ThreshBits-1:0] depth,
    output logic [    NumQueues-1:0]                               full
);

  `include "krn_params.svh"

  localparam int unsigned HalfPorts = (NumPorts + 1) / 2;
  localparam int unsigned SumBits = CancelBits + $clog2(HalfPorts + 1);

  typedef logic [ThreshBits-1:0] cells_t;

  // Sum charged and cancelled cells per queue
  logic [NumQueues-1:0][1:0][   SumBits-1:0] part;
  logic [NumQueues-1:0][1:0][   SumBits-1:0] part_next;
  logic [NumQueues-1:0][1:0][   SumBits-1:0] take;
  logic [NumQueues-1:0][1:0][   SumBits-1:0] take_next;
  logic [NumQueues-1:0][1:0]                 deq_count;
  logic [NumQueues-1:0][1:0]                 deq_count_next;

  always_comb begin
    part_next = '0;
    take_next = '0;
    for (int queue = 0; queue < NumQueues; queue++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (charge_dest[port][PortIndex] && (charge_queue[port] == QueueBits'(queue))) begin
          part_next[queue][port/HalfPorts] += SumBits'(charge_cells[port]);
        end
        if (cancel_dest[port][PortIndex] && (cancel_queue[port] == QueueBits'(queue))) begin
          take_next[queue][port/HalfPorts] += SumBits'(cancel_cells[port]);
        end
      end
    end
  end

  // Count release lanes per queue
  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      deq_count_next[queue] = 2'(deq_valid[0] && (deq_queue[0] == QueueBits'(queue))) +
          2'(deq_valid[1] && (deq_queue[1] == QueueBits'(queue)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part      <= '0;
      take      <= '0;
      deq_count <= '0;
    end else begin
      part      <= part_next;
      take      <= take_next;
      deq_count <= deq_count_next;
    end
  end

  // Update depths
  logic [NumQueues-1:0][ThreshBits:0] depth_next;

  always_comb begin
    for (int queue = 0; queue < NumQueues; queue++) begin
      depth_next[queue] = (ThreshBits + 1)'(depth[queue]) + (ThreshBits + 1)'(part[queue][0]) +
          (ThreshBits + 1)'(part[queue][1]) - (ThreshBits + 1)'(take[queue][0]) -
          (ThreshBits + 1)'(take[queue][1]) - (ThreshBits + 1)'(deq_count[queue]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        if (depth_next[queue][ThreshBits]) begin
          depth[queue] <= '0;
        end else begin
          depth[queue] <= depth_next[queue][ThreshBits-1:0];
        end
      end
    end
  end

  // Compare with the limits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full <= '0;
    end else begin
      for (int queue = 0; queue < NumQueues; queue++) begin
        full[queue] <= (depth[queue] >= queue_limit[queue]);
      end
    end
  end

`ifndef SYNTHESIS
  // checks
  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_check
    property p_no_underflow;
      @(posedge clk) disable iff (!rst_n) !depth_next[queue][ThreshBits];
    endproperty
    a_no_underflow :
    assert property (p_no_underflow)
    else $error("egress %0d queue %0d released more cells than charged", PortIndex, queue);
  end
`endif

endmodule
