// Settings RAM and commit engine cases

  localparam int unsigned CommitDelay = 86;
  localparam int unsigned WriteDelay = 3;
  localparam int unsigned InitCycles = 256;
  localparam logic [CsrAddrBits-1:0] AddrCommit = CsrAddrBits'('h0C);

  // cycle in progress, counted as the model counts (cycle 1 is the first after reset)
  function automatic int unsigned now();
    return u_model.since_reset + 1;
  endfunction

  task automatic wait_until(input int unsigned target);
    while (now() < target) @(negedge clk);
  endtask

  // Channel drivers, each called at a falling edge and returning the cycle of its handshake
  // The ready outputs are read a step after the edge, once a reset released there has reached
  // them.
  task automatic raw_aw(input logic [CsrAddrBits-1:0] addr, output int unsigned handshake);
    awaddr  = addr;
    awvalid = 1'b1;
    #1;
    while (!awready) @(negedge clk);
    handshake = now();
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic raw_w(input logic [31:0] data, input logic [3:0] strobe,
                       output int unsigned handshake);
    wdata  = data;
    wstrb  = strobe;
    wvalid = 1'b1;
    #1;
    while (!wready) @(negedge clk);
    handshake = now();
    @(negedge clk);
    wvalid = 1'b0;
  endtask

  task automatic raw_ar(input logic [CsrAddrBits-1:0] addr, output int unsigned handshake);
    araddr  = addr;
    arvalid = 1'b1;
    #1;
    while (!arready) @(negedge clk);
    handshake = now();
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic raw_b(output int unsigned handshake);
    while (!bvalid) @(negedge clk);
    bready    = 1'b1;
    handshake = now();
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic raw_r(output logic [31:0] data, output int unsigned handshake);
    while (!rvalid) @(negedge clk);
    rready    = 1'b1;
    data      = rdata;
    handshake = now();
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Address and data of one write in the same cycle, returning the later handshake
  task automatic raw_write_bytes(input logic [CsrAddrBits-1:0] addr, input logic [31:0] data,
                                 input logic [3:0] strobe, output int unsigned handshake);
    int unsigned aw_cycle;
    int unsigned w_cycle;
    fork
      raw_aw(addr, aw_cycle);
      raw_w(data, strobe, w_cycle);
    join
    handshake = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
  endtask

  task automatic raw_write(input logic [CsrAddrBits-1:0] addr, input logic [31:0] data,
                           output int unsigned handshake);
    raw_write_bytes(addr, data, 4'hF, handshake);
  endtask

  // Reset the block from a falling edge, inputs quiet
  task automatic pulse_reset();
    quiet_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic commit_now(output int unsigned taken);
    logic [1:0] resp;
    @(negedge clk);
    axi_write(AddrCommit, 32'h1, 4'hF, resp);
    taken = u_model.commit_taken;
  endtask

  // Inputs from the other units return to their reset values with the block
  task automatic quiet_inputs();
    idle_events();
    queue_depth  = '0;
    shared_use   = '0;
    headroom_use = '0;
    wd_state     = '0;
    paused       = '0;
    xoff         = '0;
  endtask

  // Write a random curve on every queue of every port
  task automatic write_curves(input int unsigned queues);
    logic [1:0] resp;
    for (int port = 0; port < NumPorts; port++) begin
      for (int q = 0; q < queues; q++) begin
        int unsigned queue_index;
        queue_index = $urandom_range(NumQueues - 1, 0);
        axi_write(cfg_addr(port, 'h200 + 4 * queue_index), $urandom(), 4'hF, resp);
        axi_write(cfg_addr(port, 'h240 + 4 * queue_index), $urandom(), 4'hF, resp);
        axi_write(cfg_addr(port, 'h280 + 4 * queue_index), $urandom(), 4'hF, resp);
      end
      axi_write(cfg_addr(port, 'h1C0), $urandom(), 4'hF, resp);
      axi_write(cfg_addr(port, 'h1B0), (port == 0) ? 32'h0 : $urandom(), 4'hF, resp);
    end
  endtask

  // Byte strobes and the clamps of PRIO_GROUP and GROUP_CTRL in the merge
  task automatic strobes_and_clamps();
    logic [31:0] data;
    logic [1:0]  resp;
    int unsigned taken;
    $display("tb_csr: byte strobes and clamps");
    axi_write(cfg_addr(CasePort2, 'h00C), 32'h4444_4444, 4'hF, resp);
    axi_write(cfg_addr(CasePort2, 'h00C), 32'h0000_F300, 4'b0010, resp);
    axi_read(cfg_addr(CasePort2, 'h00C), data, resp);
    check(data == 32'h4444_4344, $sformatf("PRIO_GROUP after a byte write of F3: %h", data));
    axi_write(cfg_addr(CasePort2, 'h084), 32'h0000_0060, 4'hF, resp);
    axi_write(cfg_addr(CasePort2, 'h084), 32'h0000_00F1, 4'b0001, resp);
    axi_read(cfg_addr(CasePort2, 'h084), data, resp);
    check(data == 32'h0000_0091, $sformatf("GROUP_CTRL[1] after a byte write of F1: %h", data));
    axi_write(cfg_addr(CasePort2, 'h084), 32'hFFFF_FFFF, 4'b0000, resp);
    axi_read(cfg_addr(CasePort2, 'h084), data, resp);
    check(data == 32'h0000_0091, $sformatf("GROUP_CTRL[1] after a write with no strobe: %h", data));
    commit_now(taken);
    check(port_cfg[CasePort2].prio_group[2] == 3'd3 && port_cfg[CasePort2].prio_group[3] == 3'd4,
          "priority 2 in group 3 after the commit");
    check(port_cfg[CasePort2].alpha_code[1] == 4'd9 && port_cfg[CasePort2].dynamic[1],
          "alpha code 9 in force");
    // a quantum below 64 and a zero seed are stored and put into force as written
    axi_write(cfg_addr(CasePort2, 'h100), 32'd10, 4'hF, resp);
    axi_read(cfg_addr(CasePort2, 'h100), data, resp);
    check(data == 32'd10 && port_cfg[CasePort2].quantum[0] == 16'd10,
          $sformatf("QUANTUM[0] of 10 reads %0d, in force %0d", data,
                    port_cfg[CasePort2].quantum[0]));
    axi_write(cfg_addr(CasePort2, 'h1B0), 32'h0, 4'hF, resp);
    axi_read(cfg_addr(CasePort2, 'h1B0), data, resp);
    check(data == 32'h0, $sformatf("LFSR_SEED of zero reads %h", data));
    axi_write(cfg_addr(CasePort2, 'h100), 32'd2048, 4'hF, resp);
    axi_write(cfg_addr(CasePort2, 'h1B0), 32'h1D87_2B41 ^ 32'(CasePort2), 4'hF, resp);
  endtask

  // Expected PRIO_GROUP read-back, every nibble above 4 read as 4
  function automatic logic [31:0] group_readback(input logic [31:0] written);
    logic [31:0] expected;
    expected = '0;
    for (int prio = 0; prio < 8; prio++) begin
      int unsigned code;
      code = (written >> (4 * prio)) & 'hF;
      expected |= 32'((code > 4) ? 4 : code) << (4 * prio);
    end
    return expected;
  endfunction

  // Group codes 5 to 15 and alpha codes 10 to 15, read back and in force after COMMIT
  task automatic group_and_alpha_codes();
    logic [31:0] words[$];
    logic [31:0] data;
    logic [31:0] expected;
    logic [1:0]  resp;
    int unsigned taken;
    $display("tb_csr: PRIO_GROUP and alpha codes above the largest group and code");

    // fixed and random PRIO_GROUP words
    words = '{32'h8888_8888, 32'h9999_9999, 32'hFEDC_BA98};
    repeat (5) words.push_back($urandom());
    foreach (words[i]) begin
      expected = group_readback(words[i]);
      if (i < 3) begin
        check(expected == 32'h4444_4444, $sformatf("bench read-back of %h is %h", words[i],
                                                    expected));
      end
      axi_write(cfg_addr(CasePort3, 'h00C), words[i], 4'hF, resp);
      axi_read(cfg_addr(CasePort3, 'h00C), data, resp);
      check(data == expected, $sformatf("PRIO_GROUP written %h reads %h, expected %h", words[i],
                                        data, expected));
      commit_now(taken);
      for (int prio = 0; prio < 8; prio++) begin
        check(port_cfg[CasePort3].prio_group[prio] == expected[4*prio+:3],
              $sformatf("PRIO_GROUP written %h puts priority %0d in group %0d, expected %0d",
                        words[i], prio, port_cfg[CasePort3].prio_group[prio],
                        expected[4*prio+:3]));
      end
    end

    // every alpha code of GROUP_CTRL[2]
    for (int code = 0; code < 16; code++) begin
      int unsigned kept;
      kept = (code > 9) ? 9 : code;
      axi_write(cfg_addr(CasePort3, 'h088), 32'(code) << 4 | 32'h1, 4'hF, resp);
      axi_read(cfg_addr(CasePort3, 'h088), data, resp);
      check(data == (32'(kept) << 4 | 32'h1),
            $sformatf("GROUP_CTRL[2] alpha code %0d reads %h", code, data));
      commit_now(taken);
      check(port_cfg[CasePort3].alpha_code[2] == 4'(kept),
            $sformatf("alpha code %0d in force as %0d", code, port_cfg[CasePort3].alpha_code[2]));
    end

    // restore the reset values
    axi_write(cfg_addr(CasePort3, 'h00C), 32'h4444_4444, 4'hF, resp);
    axi_write(cfg_addr(CasePort3, 'h088), 32'h0000_0060, 4'hF, resp);
    commit_now(taken);
  endtask

  // A shadowed and a plain write, then COMMIT taken in the B handshake of the plain one
  task automatic commit_beside_write();
    logic [1:0]  resp;
    int unsigned class_taken;
    int unsigned commit_seen;
    int unsigned class_response;
    int unsigned commit_response;
    $display("tb_csr: commit taken in the cycle of a register write's response");
    axi_write(cfg_addr(CasePort1, 'h060 + 4 * 2), 32'd4321, 4'hF, resp);
    @(negedge clk);
    raw_write(cfg_addr(CasePort1, 'h000), 32'h0000_0051, class_taken);
    raw_write(AddrCommit, 32'h1, commit_seen);
    repeat (2) @(negedge clk);
    raw_b(class_response);
    raw_b(commit_response);
    check(u_model.commit_taken == class_response,
          $sformatf("COMMIT taken in %0d, the CLASS response was in %0d", u_model.commit_taken,
                    class_response));
    check(commit_response == class_response + CommitDelay,
          $sformatf("COMMIT response in %0d, expected %0d", commit_response,
                    class_response + CommitDelay));
    check(port_cfg[CasePort1].shared_limit[2] == 20'd4321 &&
              port_cfg[CasePort1].default_prio == 3'd5,
          "shared limit and default priority in force after the commit");
  endtask

  // Writes that arrive during a commit wait for its response
  task automatic writes_held_by_commit();
    int unsigned commit_taken;
    int unsigned limit_aw;
    int unsigned limit_w;
    int unsigned commit_response;
    int unsigned limit_response;
    int unsigned quantum_taken;
    int unsigned quantum_response;
    $display("tb_csr: writes held by a commit");
    @(negedge clk);
    raw_write(AddrCommit, 32'h1, commit_taken);
    fork
      raw_aw(cfg_addr(CasePort2, 'h0C0 + 4 * 5), limit_aw);
      begin
        @(negedge clk);
        raw_w(32'd777, 4'hF, limit_w);
      end
    join
    raw_b(commit_response);
    raw_b(limit_response);
    check(commit_response == commit_taken + CommitDelay,
          $sformatf("COMMIT response in %0d, taken in %0d", commit_response, commit_taken));
    check(limit_response == commit_response + WriteDelay,
          $sformatf("held QUEUE_LIMIT write answered in %0d, the COMMIT in %0d", limit_response,
                    commit_response));
    check(port_cfg[CasePort2].queue_limit[5] != 20'd777, "held shadowed write is not in force");

    // a plain write in the middle of a second commit
    @(negedge clk);
    raw_write(AddrCommit, 32'h1, commit_taken);
    wait_until(commit_taken + 40);
    raw_write(cfg_addr(CasePort2, 'h100 + 4 * 3), 32'd4000, quantum_taken);
    raw_b(commit_response);
    raw_b(quantum_response);
    check(port_cfg[CasePort2].queue_limit[5] == 20'd777,
          "QUEUE_LIMIT in force after the second commit");
    check(quantum_response == commit_response + WriteDelay,
          $sformatf("QUANTUM write answered in %0d, the COMMIT in %0d", quantum_response,
                    commit_response));
    check(port_cfg[CasePort2].quantum[3] == 16'd4000, "QUANTUM in force after its response");
  endtask

  // Commits back to back alternate the curve banks
  task automatic back_to_back_commits();
    int unsigned first_taken;
    int unsigned second_seen;
    int unsigned first_response;
    int unsigned second_response;
    int unsigned taken;
    $display("tb_csr: commits back to back with new curves");
    for (int round = 0; round < 3; round++) begin
      write_curves(3);
      @(negedge clk);
      raw_write(AddrCommit, 32'h1, first_taken);
      raw_write(AddrCommit, 32'h1, second_seen);
      raw_b(first_response);
      raw_b(second_response);
      check(second_response == first_response + CommitDelay,
            $sformatf("second COMMIT answered in %0d, the first in %0d", second_response,
                      first_response));
    end
    write_curves(NumQueues);
    commit_now(taken);
    repeat (2 * NumQueues) @(negedge clk);
  endtask

  // Reads of the four kinds with AR in t, t + 1 and in the middle of a commit
  task automatic read_during_commit();
    logic [CsrAddrBits-1:0] addresses[4];
    int unsigned            offsets[3] = '{0, 1, 40};
    logic [31:0]            data;
    logic [1:0]             resp;
    int unsigned            taken;
    int unsigned            ar_cycle;
    int unsigned            r_cycle;
    int unsigned            response;
    $display("tb_csr: reads during a commit");
    addresses = '{cfg_addr(CasePort3, 'h00C), cfg_addr(CasePort3, 'h100), stat_addr(CasePort3, 0),
                  CsrAddrBits'('h10)};
    foreach (addresses[kind]) begin
      foreach (offsets[i]) begin
        axi_write(cfg_addr(CasePort3, 'h00C), $urandom(), 4'hF, resp);
        @(negedge clk);
        fork
          raw_write(AddrCommit, 32'h1, taken);
          begin
            repeat (offsets[i]) @(negedge clk);
            raw_ar(addresses[kind], ar_cycle);
          end
        join
        raw_r(data, r_cycle);
        raw_b(response);
        check(ar_cycle == taken + offsets[i],
              $sformatf("read AR in %0d, wanted %0d", ar_cycle, taken + offsets[i]));
        if (kind < 2) begin
          // the engine reads the settings RAMs from t + 3 to t + 84
          int unsigned due;
          due = (ar_cycle + 2 < taken + 3) ? ar_cycle + 6 : taken + 85 + 4;
          check(r_cycle == due,
                $sformatf("setting read with AR in %0d answered in %0d, COMMIT taken in %0d",
                          ar_cycle, r_cycle, taken));
        end else begin
          check(r_cycle == ar_cycle + 6,
                $sformatf("read of %h answered in %0d, AR in %0d", addresses[kind], r_cycle,
                          ar_cycle));
        end
      end
    end
  endtask

  // Reads with AR in t - 2 to t + 2 of a PRIO_GROUP write of a port: of the same word, of another
  // word of the port and of another port. The RAM of the written port serves no read in t + 1
  // and t + 2.
  task automatic read_beside_write();
    logic [CsrAddrBits-1:0] read_addr;
    logic [31:0]            data;
    logic [31:0]            old_value;
    logic [31:0]            new_value;
    int unsigned            read_port;
    int unsigned            read_offset;
    int unsigned            taken;
    int unsigned            ar_cycle;
    int unsigned            r_cycle;
    int unsigned            response;
    int unsigned            ram_cycle;
    $display("tb_csr: reads of a port in the cycles of its write");
    for (int target = 0; target < 3; target++) begin
      read_port   = (target == 2) ? CasePort2 : CasePort3;
      if (target == 2 && CasePort2 == CasePort3) begin
        $display("tb_csr: no other port to read beside the write, so that case is not run");
        continue;
      end
      read_offset = (target == 1) ? 'h010 : 'h00C;
      read_addr   = cfg_addr(read_port, read_offset);
      for (int lead = -2; lead <= 2; lead++) begin
        old_value = u_model.shadow[read_port][read_offset];
        new_value = $urandom() & 32'h3333_3333;
        @(negedge clk);
        fork
          begin
            if (lead > 0) repeat (lead) @(negedge clk);
            raw_ar(read_addr, ar_cycle);
          end
          begin
            if (lead < 0) repeat (-lead) @(negedge clk);
            raw_write(cfg_addr(CasePort3, 'h00C), new_value, taken);
          end
        join
        raw_r(data, r_cycle);
        raw_b(response);
        ram_cycle = ar_cycle + 2;
        if (read_port == CasePort3 && (ram_cycle == taken + 1 || ram_cycle == taken + 2)) begin
          ram_cycle = taken + 3;
        end
        check(ar_cycle == taken + lead, $sformatf("AR in %0d, write taken in %0d", ar_cycle, taken));
        check(data == ((target == 0 && ram_cycle > taken) ? new_value : old_value)
                  && r_cycle == ram_cycle + 4,
              $sformatf("read of %h with AR in %0d beside a write taken in %0d: %h in %0d, old %h, new %h",
                        read_addr, ar_cycle, taken, data, r_cycle, old_value, new_value));
      end
    end

    // a write with no strobe still takes the RAM, an unmapped word of the region does not
    for (int kind = 0; kind < 2; kind++) begin
      @(negedge clk);
      fork
        raw_ar(cfg_addr(CasePort3, 'h010), ar_cycle);
        begin
          @(negedge clk);
          raw_write_bytes(cfg_addr(CasePort3, (kind == 0) ? 'h00C : 'h018), 32'hFFFF_FFFF,
                          4'(kind * 15), taken);
        end
      join
      raw_r(data, r_cycle);
      raw_b(response);
      check(ar_cycle + 1 == taken && r_cycle == ((kind == 0) ? taken + 7 : taken + 5),
            $sformatf("read with AR in %0d beside a %s write taken in %0d answered in %0d", ar_cycle,
                      (kind == 0) ? "strobeless" : "unmapped", taken, r_cycle));
    end

    // a byte of GLOBAL_RESERVE with AR in t and t + 1, which the read path takes in a + 2
    for (int lead = 0; lead <= 1; lead++) begin
      old_value = 32'(u_model.reserve_shadow);
      new_value = (old_value & 32'hFFFF_00FF) | (32'($urandom_range(255, 0)) << 8);
      @(negedge clk);
      fork
        raw_write_bytes(CsrAddrBits'('h10), new_value, 4'b0010, taken);
        begin
          if (lead > 0) repeat (lead) @(negedge clk);
          raw_ar(CsrAddrBits'('h10), ar_cycle);
        end
      join
      fork
        raw_r(data, r_cycle);
        raw_b(response);
      join
      check(ar_cycle == taken + lead && data == ((lead == 1) ? new_value : old_value),
            $sformatf("GLOBAL_RESERVE with AR in %0d beside a byte write taken in %0d: %h, old %h",
                      ar_cycle, taken, data, old_value));
    end
  endtask

  // Reads waiting for the initialization beside a write of the last port taken in cycle 256
  task automatic reads_beside_first_write();
    int unsigned ar_targets[4] = '{1, 5, 254, 255};
    int unsigned last;
    int unsigned taken;
    int unsigned ar_cycle;
    int unsigned r_cycle;
    int unsigned response;
    logic [31:0] data;
    $display("tb_csr: reads waiting for the initialization beside the first write");
    last = NumPorts - 1;
    for (int same = 0; same < 2; same++) begin
      if (same == 0 && last == 0) begin
        $display("tb_csr: no port other than the written one, so its reads are not run");
        continue;
      end
      foreach (ar_targets[i]) begin
        @(negedge clk);
        pulse_reset();
        fork
          begin
            wait_until(3);
            raw_write(cfg_addr(last, 'h00C), 32'h0000_2000, taken);
          end
          begin
            wait_until(ar_targets[i]);
            raw_ar(cfg_addr((same == 1) ? last : 0, 'h00C), ar_cycle);
          end
        join
        fork
          raw_r(data, r_cycle);
          raw_b(response);
        join
        check(ar_cycle == ar_targets[i] && response == InitCycles + WriteDelay,
              $sformatf("AR in %0d, write answered in %0d", ar_cycle, response));
        check((same == 1) ? (data == 32'h0000_2000 && r_cycle == InitCycles + 3 + 4) :
                            (data == 32'h4444_4444 && r_cycle == InitCycles + 1 + 4),
              $sformatf("PRIO_GROUP of port %0d with AR in %0d gave %h in %0d",
                        (same == 1) ? last : 0, ar_cycle, data, r_cycle));
      end
    end
  endtask

  // Reset in t + 1 and t + 2 of a write, before its write-back
  task automatic reset_in_write();
    int unsigned taken;
    logic [31:0] data;
    logic [1:0]  resp;
    $display("tb_csr: reset in the cycles of a write");
    for (int delay = 1; delay <= 2; delay++) begin
      wait_until(InitCycles + 1);
      @(negedge clk);
      raw_write(cfg_addr(CasePort2, 'h004), 32'h0123_4567, taken);
      if (delay == 2) @(negedge clk);
      check(now() == taken + delay, $sformatf("reset in %0d of a write taken in %0d", now(), taken));
      pulse_reset();
      check(port_cfg[CasePort2].pcp_prio == krn_csr_pkg::live_reset(CasePort2, NumPorts).pcp_prio,
            "PCP_MAP in force after a reset in a write");
      axi_read(cfg_addr(CasePort2, 'h004), data, resp);
      check(data == 32'h7654_3210, $sformatf("PCP_MAP after a reset in t + %0d: %h", delay, data));
    end
  endtask

  // One byte written in every plain word of every port after reset, in force checked by the model
  task automatic plain_bytes_after_reset();
    logic [1:0]  resp;
    int unsigned written;
    $display("tb_csr: one byte of every plain register after reset");
    @(negedge clk);
    pulse_reset();

    // an unmapped word of the region also waits for the initialization
    begin
      int unsigned taken;
      int unsigned response;
      raw_write(cfg_addr(0, 'h018), 32'hFFFF_FFFF, taken);
      raw_b(response);
      check(taken == 1 && response == InitCycles + WriteDelay && bresp == 2'b10,
            $sformatf("unmapped word handshaken in %0d answered in %0d", taken, response));
    end
    written = 0;
    for (int port = 0; port < NumPorts; port++) begin
      for (int word = 0; word < 256; word++) begin
        if (u_model.setting_known(4 * word) && !u_model.setting_shadowed(4 * word)) begin
          axi_write(cfg_addr(port, 4 * word), $urandom(), 4'b0001 << $urandom_range(3, 0), resp);
          check(resp == 2'b00, $sformatf("byte write of offset %h", 4 * word));
          written++;
        end
      end
    end
    $display("tb_csr: %0d byte writes of plain registers", written);
  endtask

  // Reset in the middle of a commit
  task automatic reset_in_commit();
    int unsigned taken;
    int unsigned ar_cycle;
    int unsigned r_cycle;
    logic [31:0] data;
    logic [1:0]  resp;
    $display("tb_csr: reset in the middle of a commit");
    write_curves(2);
    axi_write(cfg_addr(0, 'h00C), 32'h0000_0123, 4'hF, resp);
    axi_write(cfg_addr(CasePort1, 'h100), 32'd5000, 4'hF, resp);
    axi_write(CsrAddrBits'('h10), 32'd999, 4'hF, resp);
    @(negedge clk);
    raw_write(AddrCommit, 32'h1, taken);
    wait_until(taken + 44);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    raw_ar(CsrAddrBits'('h10), ar_cycle);
    check(ar_cycle == 1, $sformatf("GLOBAL_RESERVE read with AR in cycle %0d after reset", ar_cycle));
    raw_r(data, r_cycle);
    check(data == 32'(NumPorts * 145 + 10 * NumBanks),
          $sformatf("GLOBAL_RESERVE after reset: %0d", data));
    @(negedge clk);
    raw_ar(cfg_addr(CasePort1, 'h100), ar_cycle);
    raw_r(data, r_cycle);
    check(data == 32'd2048 && r_cycle == InitCycles + 1 + 4,
          $sformatf("QUANTUM[0] after reset: %0d in cycle %0d", data, r_cycle));
    axi_read(cfg_addr(0, 'h00C), data, resp);
    check(data == 32'h4444_4444, $sformatf("PRIO_GROUP after reset: %h", data));
  endtask

  // Accesses from the first cycle after reset
  task automatic first_cycle_after_reset();
    int unsigned irq_taken;
    int unsigned ar_cycle;
    int unsigned r_cycle;
    int unsigned taken;
    int unsigned response;
    int unsigned commit_taken;
    int unsigned commit_response;
    logic [31:0] data;
    int unsigned last;
    $display("tb_csr: accesses from the first cycle after reset");
    last = NumPorts - 1;
    @(negedge clk);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fork
      raw_write(CsrAddrBits'('h18), 32'h5, irq_taken);
      raw_ar(cfg_addr(last, 'h00C), ar_cycle);
    join
    raw_b(response);
    check(irq_taken == 1 && response == 4,
          $sformatf("IRQ_ENABLE written in cycle %0d answered in %0d", irq_taken, response));
    raw_write(cfg_addr(last, 'h00C), 32'h0000_1000, taken);
    raw_b(response);
    check(response == InitCycles + WriteDelay,
          $sformatf("PRIO_GROUP written in cycle %0d answered in %0d", taken, response));
    // The read waits for the initialization and then for the write taken in cycle 256, whose RAM
    // accesses take cycles 257 and 258, so it reads the written word in 259.
    raw_r(data, r_cycle);
    check(ar_cycle == 1 && r_cycle == InitCycles + 3 + 4 && data == 32'h0000_1000,
          $sformatf("PRIO_GROUP read with AR in %0d gave %h in %0d", ar_cycle, data, r_cycle));
    raw_write(cfg_addr(last, 'h010), 32'h0000_0002, taken);
    raw_b(response);
    raw_write(AddrCommit, 32'h1, taken);
    raw_b(commit_response);
    commit_taken = u_model.commit_taken;
    check(commit_response == commit_taken + CommitDelay,
          $sformatf("COMMIT taken in %0d answered in %0d", commit_taken, commit_response));
    check(port_cfg[last].prio_group[3] == 3'd1 && port_cfg[last].lossless == 4'h2,
          "lossless group of the last port in force");
    $display("tb_csr: lossless group of port %0d in force from cycle %0d after reset", last,
             commit_response);
  endtask

  // A COMMIT handshaken in the first cycle after reset is taken in cycle 256
  task automatic commit_in_first_cycle();
    int unsigned seen;
    int unsigned response;
    $display("tb_csr: COMMIT in the first cycle after reset");
    @(negedge clk);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    raw_write(AddrCommit, 32'h1, seen);
    raw_b(response);
    check(seen == 1 && response == InitCycles + CommitDelay,
          $sformatf("COMMIT handshaken in %0d answered in %0d", seen, response));
  endtask

  // Package functions of the settings, word by word against the register tables of the model
  // The design calls live_reset, commit_words and staged_count only for constants, and reaches
  // the unmapped words of the others only through them, so they are called here as well.
  typedef logic [31:0] image_t[int unsigned];

  function automatic bit curve_offset(int unsigned offset);
    return offset >= 'h200 && offset < 'h2C0;
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // Random value of every register of a port, cut to its register bits
  function automatic image_t random_image();
    image_t image;
    image = u_model.reset_image(0);
    foreach (image[offset]) image[offset] = u_model.merged_value(offset, 0, $urandom(), 4'hF);
    return image;
  endfunction

  task automatic settings_functions();
    int unsigned    checked;
    int unsigned    words[256];
    int unsigned    seen[int unsigned];
    image_t         image;
    image_t         shadow_image;
    krn_port_cfg_t  cfg;
    krn_port_cfg_t  expected_cfg;
    krn_csr_pkg::staged_t staged;
    logic [krn_csr_pkg::CommitSteps-1:0][7:0] commit_words;
    $display("tb_csr: settings functions against the register tables");
    checked = 0;

    // decode, register bits, reset values and clamps of every word
    for (int word = 0; word < 1024; word++) begin
      check(krn_csr_pkg::setting_mapped(10'(word)) == u_model.setting_known(4 * word),
            $sformatf("setting_mapped of offset %h", 4 * word));
      checked++;
    end
    for (int word = 0; word < 256; word++) begin
      int unsigned offset;
      bit          known;
      offset = 4 * word;
      known  = u_model.setting_known(offset);
      check(krn_csr_pkg::setting_mask(8'(word)) == (known ? u_model.setting_mask(offset) : 32'h0),
            $sformatf("setting_mask of offset %h", offset));
      for (int port = 0; port < NumPorts; port++) begin
        check(krn_csr_pkg::setting_reset(8'(word), port, NumPorts) ==
                  (known ? u_model.setting_reset(port, offset) : 32'h0),
              $sformatf("setting_reset of offset %h port %0d", offset, port));
      end
      for (int trial = 0; trial < 16; trial++) begin
        logic [31:0] value;
        value = (trial == 0) ? 32'hFFFF_FFFF : $urandom();
        check(krn_csr_pkg::setting_fix(8'(word), value) ==
                  (known ? u_model.merged_value(offset, value, value, 4'hF) : 32'h0),
              $sformatf("setting_fix of offset %h and %h", offset, value));
      end
      if (known) begin
        check(krn_csr_pkg::staged_word(8'(word)) ==
                  (u_model.setting_shadowed(offset) && !curve_offset(offset)),
              $sformatf("staged_word of offset %h", offset));
      end
      checked += 2 + NumPorts;
    end

    // the merged word of a write into the settings in force, which only the plain registers take
    for (int word = 0; word < 256; word++) begin
      for (int trial = 0; trial < 4; trial++) begin
        int unsigned offset;
        logic [31:0] data;
        logic [3:0]  strobe;
        logic [31:0] old_value;
        offset    = 4 * word;
        data      = $urandom();
        strobe    = (trial == 0) ? 4'hF : 4'($urandom_range(15, 0));
        image     = random_image();
        cfg       = u_model.image_cfg(image);
        old_value = image.exists(offset) ? image[offset] : 32'h0;
        if (u_model.setting_known(offset) && !u_model.setting_shadowed(offset)) begin
          image[offset] = u_model.merged_value(offset, image[offset], data, strobe);
        end
        expected_cfg = u_model.image_cfg(image);
        check(krn_csr_pkg::load_live(cfg, 8'(word), krn_csr_pkg::setting_fix(
                  8'(word), krn_csr_pkg::blend(old_value, data, strobe_mask(strobe))))
                  == expected_cfg,
              $sformatf("load_live of offset %h, data %h, strobes %b", offset, data, strobe));
        checked++;
      end
    end

    // every word through the staging register in any order, then the staged set in force
    foreach (words[i]) words[i] = i;
    for (int trial = 0; trial < 32; trial++) begin
      image        = random_image();
      shadow_image = random_image();
      for (int i = 0; i < $bits(staged); i += 32) staged[i+:32] = $urandom();
      words.shuffle();
      foreach (words[i]) begin
        int unsigned offset;
        offset = 4 * words[i];
        staged = krn_csr_pkg::load_staged(staged, 8'(words[i]),
                                          shadow_image.exists(offset) ? shadow_image[offset] :
                                                                        $urandom());
      end
      cfg = krn_csr_pkg::with_staged(u_model.image_cfg(image), staged);
      foreach (u_model.specs[i]) begin
        if (u_model.specs[i].shadowed) begin
          image[u_model.specs[i].offset] = shadow_image[u_model.specs[i].offset];
        end
      end
      check(cfg == u_model.image_cfg(image), $sformatf("staged set in force, trial %0d", trial));
      checked++;
    end

    // settings in force after reset
    for (int port = 0; port < NumPorts; port++) begin
      check(krn_csr_pkg::live_reset(port, NumPorts) == u_model.image_cfg(u_model.reset_image(port)),
            $sformatf("live_reset of port %0d", port));
      checked++;
    end

    // a commit reads every shadowed register once in t + 3 to t + 84, the seed last
    commit_words = krn_csr_pkg::commit_words();
    check(krn_csr_pkg::CommitSteps == 82, $sformatf("%0d commit steps", krn_csr_pkg::CommitSteps));
    for (int step = 0; step < krn_csr_pkg::CommitSteps; step++) begin
      int unsigned offset;
      offset = 4 * commit_words[step];
      seen[offset] = seen.exists(offset) ? seen[offset] + 1 : 1;
    end
    check(4 * commit_words[krn_csr_pkg::CommitSteps-1] == 'h1B0, "LFSR_SEED read last");
    begin
      int unsigned shadowed;
      int unsigned staged_words;
      shadowed     = 0;
      staged_words = 0;
      foreach (u_model.specs[i]) begin
        if (u_model.specs[i].shadowed) begin
          shadowed++;
          if (!curve_offset(u_model.specs[i].offset)) staged_words++;
          check(seen.exists(u_model.specs[i].offset) && seen[u_model.specs[i].offset] == 1,
                $sformatf("commit reads of %s", u_model.specs[i].name));
        end
      end
      check(seen.size() == shadowed + 1 && seen['h1B0] == 1,
            $sformatf("commit reads %0d words, %0d shadowed registers and LFSR_SEED", seen.size(),
                      shadowed));
      check(krn_csr_pkg::staged_count() == staged_words,
            $sformatf("staged_count %0d, %0d shadowed registers outside the curves",
                      krn_csr_pkg::staged_count(), staged_words));
    end
    $display("tb_csr: %0d results of the settings functions checked", checked);
  endtask
