// Karnal-TM netlist X check

`timescale 1ps / 1ps

module tb_xcheck;
  parameter integer Ports = 2;
  parameter integer DataBits = 128;
  parameter integer IdleCycles = 300;
  parameter integer ReadCycles = 200;
  parameter integer ReadTimeout = 100;

  localparam [31:0] IdValue = 32'h4B524E10;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  reg  [Ports*DataBits-1:0]   rx_tdata = 0;
  reg  [Ports*DataBits/8-1:0] rx_tkeep = 0;
  reg  [Ports-1:0]            rx_tlast = 0;
  reg  [Ports-1:0]            rx_tvalid = 0;
  wire [Ports-1:0]            rx_tready;
  reg  [Ports*(Ports+5)-1:0]  rx_tuser = 0;
  wire [Ports*DataBits-1:0]   tx_tdata;
  wire [Ports*DataBits/8-1:0] tx_tkeep;
  wire [Ports-1:0]            tx_tlast;
  wire [Ports-1:0]            tx_tvalid;
  reg  [Ports-1:0]            tx_tready = 0;
  wire [Ports-1:0]            tx_tuser;
  reg  [17:0]                 awaddr = 0;
  reg                         awvalid = 0;
  wire                        awready;
  reg  [31:0]                 wdata = 0;
  reg  [3:0]                  wstrb = 0;
  reg                         wvalid = 0;
  wire                        wready;
  wire [1:0]                  bresp;
  wire                        bvalid;
  reg                         bready = 0;
  reg  [17:0]                 araddr = 0;
  reg                         arvalid = 0;
  wire                        arready;
  wire [31:0]                 rdata;
  wire [1:0]                  rresp;
  wire                        rvalid;
  reg                         rready = 0;
  wire                        irq;

  integer cycle = 0;
  integer unknown_cycles = 0;
  integer checked_cycles = 0;
  integer failures = 0;
  integer wait_cycles;
  reg     checking = 1'b0;
  reg     read_done;

  // 320 MHz core clock
  always #1562 clk = ~clk;

  krn_tm dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_tdata      (rx_tdata),
      .rx_tkeep      (rx_tkeep),
      .rx_tlast      (rx_tlast),
      .rx_tvalid     (rx_tvalid),
      .rx_tready     (rx_tready),
      .rx_tuser      (rx_tuser),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready),
      .tx_tuser      (tx_tuser),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .irq           (irq)
  );

  // Check the control outputs between clock edges
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      if (^{rx_tready, tx_tvalid, tx_tlast, awready, wready, bvalid, arready, rvalid, irq} === 1'bx)
      begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 10)
          $display("xcheck: cycle %0d unknown control output rx_tready=%b tx_tvalid=%b tx_tlast=%b awready=%b wready=%b bvalid=%b arready=%b rvalid=%b irq=%b",
                   cycle, rx_tready, tx_tvalid, tx_tlast, awready, wready, bvalid, arready,
                   rvalid, irq);
      end
    end
  end

  initial begin
    // Hold reset from time zero
    $display("xcheck: reset asserted, every flop starts at X");
    repeat (20) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    checking = 1'b1;
    $display("xcheck: reset released, %0d idle cycles", IdleCycles);
    repeat (IdleCycles) @(posedge clk);

    // Read the ID register
    $display("xcheck: reading ID");
    @(negedge clk);
    araddr  = 18'h0;
    arvalid = 1'b1;
    rready  = 1'b1;
    read_done = 1'b0;
    wait_cycles = 0;
    while (!read_done && wait_cycles < ReadTimeout) begin
      @(posedge clk);
      if (arready === 1'b1) arvalid <= 1'b0;
      if (rvalid === 1'b1) begin
        read_done = 1'b1;
        if (rdata !== IdValue || rresp !== 2'b00) begin
          $display("xcheck: FAIL ID reads %h response %b, expected %h response 00", rdata, rresp,
                   IdValue);
          failures = failures + 1;
        end else $display("xcheck: ID reads %h", rdata);
      end
      wait_cycles = wait_cycles + 1;
    end
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b0;
    if (!read_done) begin
      $display("xcheck: FAIL no read response within %0d cycles", ReadTimeout);
      failures = failures + 1;
    end
    repeat (ReadCycles) @(posedge clk);

    // Report
    @(negedge clk);
    checking = 1'b0;
    if (unknown_cycles != 0) begin
      $display("xcheck: FAIL %0d of %0d cycles after reset had an unknown control output",
               unknown_cycles, checked_cycles);
      failures = failures + 1;
    end
    if (failures == 0) $display("xcheck: PASS %0d cycles after reset, every control output known",
                                checked_cycles);
    else $display("xcheck: FAIL %0d failures", failures);
    $finish;
  end
endmodule
