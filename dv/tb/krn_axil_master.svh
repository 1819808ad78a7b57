// AXI4-Lite master with random backpressure

class krn_axil_master;
  krn_vif_t    vif;
  int unsigned stall_percent;
  semaphore    lock;
  int unsigned writes;
  int unsigned reads;

  function new(krn_vif_t vif);
    this.vif = vif;
    stall_percent = 30;
    lock = new(1);
  endfunction

  function bit stall();
    return ($urandom % 100) < stall_percent;
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.wvalid  = 0;
    vif.bready  = 0;
    vif.arvalid = 0;
    vif.rready  = 0;
    vif.awaddr  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.araddr  = '0;
  endfunction

  // Write with address and data presented in random order and a random bready
  task write(int unsigned addr, logic [31:0] data, output logic [1:0] resp,
             input logic [3:0] strb = 4'hF);
    bit address_done = 0;
    bit data_done = 0;
    bit response_done = 0;
    lock.get();
    while (!response_done) begin
      @(negedge vif.clk);
      vif.awvalid = !address_done && (vif.awvalid || !stall());
      vif.awaddr  = krn_pkg::CsrAddrBits'(addr);
      vif.wvalid  = !data_done && (vif.wvalid || !stall());
      vif.wdata   = data;
      vif.wstrb   = strb;
      vif.bready  = address_done && data_done && !stall();
      #1;
      if (vif.awvalid && vif.awready) address_done = 1;
      if (vif.wvalid && vif.wready) data_done = 1;
      if (vif.bvalid && vif.bready) begin
        resp = vif.bresp;
        response_done = 1;
      end
    end
    @(negedge vif.clk);
    idle();
    writes++;
    lock.put();
  endtask

  task read(int unsigned addr, output logic [31:0] data, output logic [1:0] resp);
    bit address_done = 0;
    bit response_done = 0;
    lock.get();
    while (!response_done) begin
      @(negedge vif.clk);
      vif.arvalid = !address_done && (vif.arvalid || !stall());
      vif.araddr  = krn_pkg::CsrAddrBits'(addr);
      vif.rready  = address_done && !stall();
      #1;
      if (vif.arvalid && vif.arready) address_done = 1;
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        resp = vif.rresp;
        response_done = 1;
      end
    end
    @(negedge vif.clk);
    idle();
    reads++;
    lock.put();
  endtask
endclass
