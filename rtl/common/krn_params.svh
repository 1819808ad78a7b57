// Sizes derived from the build configuration

// Each unit uses a subset of these sizes, so unused ones are not reported.
/* verilator lint_off UNUSEDPARAM */

localparam int unsigned NumPorts = Cfg.num_ports;
localparam int unsigned PortBits = krn_pkg::krn_clog2(Cfg.num_ports);
localparam int unsigned DataBits = Cfg.port_data_bits;
localparam int unsigned KeepBits = Cfg.port_data_bits / 8;
localparam int unsigned CellBits = Cfg.cell_bytes * 8;
localparam int unsigned BeatsPerCell = (Cfg.cell_bytes * 8) / Cfg.port_data_bits;
localparam int unsigned NumBanks = Cfg.num_banks;
localparam int unsigned BankBits = krn_pkg::krn_clog2(Cfg.num_banks);
localparam int unsigned RowBits = krn_pkg::krn_clog2(Cfg.bank_rows);
localparam int unsigned CellAddrBits = BankBits + RowBits;
localparam int unsigned CellCountBits = $clog2(Cfg.num_cells + 1);
localparam int unsigned DescBits = krn_pkg::krn_clog2(Cfg.descs_per_port);
localparam int unsigned DescCountBits = $clog2(Cfg.descs_per_port + 1);
localparam int unsigned LenBits = $clog2(Cfg.max_frame_bytes + 1);
localparam int unsigned MaxStreamBytes = Cfg.max_frame_bytes - 4;
localparam int unsigned MaxFrameCells = (MaxStreamBytes + Cfg.cell_bytes - 1) / Cfg.cell_bytes + 1;
localparam int unsigned FrameCellBits = $clog2(MaxFrameCells + 1);
localparam int unsigned StampBits = Cfg.stamp_bits;
localparam int unsigned CopyBits = $clog2(Cfg.num_ports + 1);
localparam int unsigned WindowBits = krn_pkg::krn_clog2(Cfg.window_frames);
localparam int unsigned CounterBits = Cfg.counter_bits;
localparam int unsigned RxUserBits = 5 + Cfg.num_ports;
localparam int unsigned TxUserBits = 1;
/* verilator lint_on UNUSEDPARAM */
