// Port setting registers

module krn_csr_settings
  import krn_pkg::*;
  import krn_csr_pkg::*;
#(
    parameter krn_cfg_t Cfg = KrnCfgLarge
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // old word of a register write, read in the cycle before its command cycle
    input  logic                                           merge_valid,
    input  logic            [krn_port_bits(Cfg)-1:0]       merge_port,
    input  setting_word_t                                  merge_word,
    // register write, in its command cycle
    input  logic                                           write_valid,
    input  logic            [krn_port_bits(Cfg)-1:0]       write_port,
    input  setting_word_t                                  write_word,
    input  logic            [                  31:0]       write_data,
    input  logic            [                  31:0]       write_mask,
    // commit, in its command cycle
    input  logic                                           commit,
    output logic                                           ready,
    output logic                                           busy,
    output logic                                           apply,
    // register read, data in the cycle after the grant
    input  logic                                           read_valid,
    input  logic            [krn_port_bits(Cfg)-1:0]       read_port,
    input  setting_word_t                                  read_word,
    output logic                                           read_grant,
    output logic            [                  31:0]       read_data,
    // settings in force
    output krn_port_cfg_t   [     Cfg.num_ports-1:0]       port_cfg,
    output logic            [         QueueBits-1:0]       wred_queue,
    output krn_wred_curve_t [     Cfg.num_ports-1:0]       wred_curve,
    output logic                                           seed_load,
    output logic            [     Cfg.num_ports-1:0][31:0] seed
);

  `include "krn_params.svh"

  localparam logic [CommitSteps-1:0][SettingBits-1:0] CommitWords = commit_words();
  localparam int unsigned StepBits = $clog2(CommitSteps);
  localparam int unsigned CurveBits = $bits(krn_wred_curve_t);
  localparam krn_wred_curve_t ResetCurve = '{min: '0, max: '1, mantissa: '0, shift: '0};

  if (staged_count() != StagedSteps) begin : g_staged_count
    $error(
        "krn_csr_settings: %0d staged words, the commit steps expect %0d",
        staged_count(),
        StagedSteps
    );
  end

  // Write the reset words after reset
  logic          init_busy;
  setting_word_t init_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_word <= '0;
    end else if (init_busy) begin
      init_word <= init_word + 1'b1;
      if (init_word == '1) begin
        init_busy <= 1'b0;
      end
    end
  end

  assign ready = !init_busy;

  // Step through the commit reads
  logic                         running;
  logic                         reading;
  logic          [StepBits-1:0] step;
  logic                         data_valid;
  setting_word_t                data_word;
  logic                         data_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      reading    <= 1'b0;
      step       <= '0;
      data_valid <= 1'b0;
      data_word  <= '0;
      data_last  <= 1'b0;
    end else begin
      data_valid <= reading;
      data_word  <= CommitWords[step];
      data_last  <= reading && (step == StepBits'(CommitSteps - 1));
      if (commit) begin
        running <= 1'b1;
        reading <= 1'b1;
        step    <= '0;
      end else if (reading) begin
        if (step == StepBits'(CommitSteps - 1)) begin
          reading <= 1'b0;
        end else begin
          step <= step + 1'b1;
        end
      end
      if (apply) begin
        running <= 1'b0;
      end
    end
  end

  assign busy = running;
  assign apply = data_last;

  // A read waits while its port's RAM reads or writes the word of a register write, so it never
  // meets a write of its word.
  assign read_grant = read_valid && ready && !reading
      && !(merge_valid && merge_port == read_port) && !(write_valid && write_port == read_port);

  // One settings RAM per port
  logic [NumPorts-1:0][31:0] ram_data;
  logic [        31:0]       merged;
  logic [PortBits-1:0]       read_port_q;

  assign merged = setting_fix(write_word, blend(ram_data[write_port], write_data, write_mask));

  for (genvar port = 0; port < NumPorts; port++) begin : g_ram
    logic                 wr_en;
    setting_word_t        wr_addr;
    logic          [31:0] wr_data;
    logic                 rd_en;
    setting_word_t        rd_addr;
    logic                 merge_read;
    logic                 register_read;

    assign merge_read    = merge_valid && (merge_port == PortBits'(port));
    assign register_read = read_grant && (read_port == PortBits'(port));
    assign rd_en         = reading || merge_read || register_read;
    assign wr_en         = init_busy || (write_valid && write_port == PortBits'(port));
    assign wr_addr       = init_busy ? init_word : write_word;
    assign wr_data       = init_busy ? setting_reset(init_word, port, NumPorts) : merged;

    always_comb begin
      if (reading) begin
        rd_addr = CommitWords[step];
      end else if (merge_read) begin
        rd_addr = merge_word;
      end else begin
        rd_addr = read_word;
      end
    end

    krn_ram_1r1w #(
        .Depth(SettingWords),
        .Width(32)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(ram_data[port])
    );
  end

  // Return a register read
  always_ff @(posedge clk) begin
    if (read_grant) begin
      read_port_q <= read_port;
    end
  end

  assign read_data = ram_data[read_port_q];

  // Stage the shadowed words and keep the settings in force
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    krn_csr_port #(
        .PortIndex(port),
        .NumPorts (NumPorts)
    ) u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .load_valid (write_valid && (write_port == PortBits'(port))),
        .load_word  (write_word),
        .load_data  (merged),
        .stage_valid(data_valid && !data_last),
        .stage_word (data_word),
        .stage_data (ram_data[port]),
        .apply      (apply),
        .port_cfg   (port_cfg[port])
    );
  end

  // Collect the curves of one queue of every port
  logic                                 curve_write;
  krn_wred_curve_t [NumPorts-1:0]       curve_next;
  logic            [NumPorts-1:0][19:0] min_held;
  logic            [NumPorts-1:0][19:0] max_held;

  assign curve_write = data_valid && (data_word[7:4] == 4'(BlockWredSlope));

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (data_valid && data_word[7:4] == 4'(BlockWredMin)) begin
        min_held[port] <= ram_data[port][ThreshBits-1:0];
      end
      if (data_valid && data_word[7:4] == 4'(BlockWredMax)) begin
        max_held[port] <= ram_data[port][ThreshBits-1:0];
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      curve_next[port] = '{
          min: min_held[port],
          max: max_held[port],
          mantissa: ram_data[port][15:0],
          shift: ram_data[port][20:16]
      };
    end
  end

  // Curves in force, in two banks
  logic                            bank;
  logic                            curves_valid;
  logic            [QueueBits-1:0] curve_queue;
  logic            [QueueBits-1:0] queue_next;
  krn_wred_curve_t [ NumPorts-1:0] curve_data;

  assign queue_next = (curve_queue == QueueBits'(NumQueues - 1)) ? '0 : curve_queue + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank         <= 1'b0;
      curves_valid <= 1'b0;
      curve_queue  <= '0;
    end else begin
      curve_queue <= queue_next;
      if (apply) begin
        bank         <= !bank;
        curves_valid <= 1'b1;
      end
    end
  end

  // The read in the apply cycle already takes the new bank, so the new curves show with the
  // rest of the commit.
  krn_ram_1r1w #(
      .Depth(2 * 16),
      .Width(NumPorts * CurveBits)
  ) u_curves (
      .clk    (clk),
      .wr_en  (curve_write),
      .wr_addr({!bank, data_word[3:0]}),
      .wr_data(curve_next),
      .rd_en  (1'b1),
      .rd_addr({bank ^ apply, queue_next}),
      .rd_data(curve_data)
  );

  always_comb begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      wred_curve[port] = curves_valid ? curve_data[port] : ResetCurve;
    end
  end

  assign wred_queue = curve_queue;
  assign seed_load  = apply;
  assign seed       = ram_data;

`ifndef SYNTHESIS
  // checks
  property p_write_when_ready;
    @(posedge clk) disable iff (!rst_n) write_valid |-> ready && !running;
  endproperty
  a_write_when_ready :
  assert property (p_write_when_ready);

  property p_merge_when_ready;
    @(posedge clk) disable iff (!rst_n) merge_valid |-> ready && !running && !reading;
  endproperty
  a_merge_when_ready :
  assert property (p_merge_when_ready);

  property p_commit_when_ready;
    @(posedge clk) disable iff (!rst_n) commit |-> ready && !running && !write_valid;
  endproperty
  a_commit_when_ready :
  assert property (p_commit_when_ready);

  property p_merge_before_write;
    @(posedge clk) disable iff (!rst_n) write_valid |-> $past(
        merge_valid
    ) && $past(
        merge_port
    ) == write_port && $past(
        merge_word
    ) == write_word;
  endproperty
  a_merge_before_write :
  assert property (p_merge_before_write);

  property p_write_port_range;
    @(posedge clk) disable iff (!rst_n) write_valid |-> int'(write_port) < NumPorts;
  endproperty
  a_write_port_range :
  assert property (p_write_port_range);

  property p_read_port_range;
    @(posedge clk) disable iff (!rst_n) read_valid |-> int'(read_port) < NumPorts;
  endproperty
  a_read_port_range :
  assert property (p_read_port_range);

  property p_apply_after_reads;
    @(posedge clk) disable iff (!rst_n) apply |-> running && !reading;
  endproperty
  a_apply_after_reads :
  assert property (p_apply_after_reads);

  property p_curve_queue_range;
    @(posedge clk) disable iff (!rst_n) curve_queue < QueueBits'(NumQueues);
  endproperty
  a_curve_queue_range :
  assert property (p_curve_queue_range);

  property p_write_after_merge;
    @(posedge clk) disable iff (!rst_n) merge_valid |=> write_valid;
  endproperty
  a_write_after_merge :
  assert property (p_write_after_merge);

  // The register-file build relies on a read never meeting a write of its word
  for (genvar port = 0; port < NumPorts; port++) begin : g_ram_check
    property p_no_read_of_written_word;
      @(posedge clk) disable iff (!rst_n) !(g_ram[port].rd_en && g_ram[port].wr_en
          && g_ram[port].rd_addr == g_ram[port].wr_addr);
    endproperty
    a_no_read_of_written_word :
    assert property (p_no_read_of_written_word);
  end
`endif

endmodule
