  // REFUSED REGISTER ACCESSES
  // Every access that the register map refuses must end with PSLVERR and
  // leave the register as it was, under traffic on every port. A read that
  // ends with PSLVERR returns zero.
  task automatic cover_read_refused(bit [11:0] addr);
    bit [31:0] value;
    bit error;
    u_fw.u_apb.read(addr, value, error);
    if (!error) tb_error($sformatf("read of 0x%03x ended without PSLVERR", addr));
    if (value != 32'h0) tb_error($sformatf("read of 0x%03x with PSLVERR returned 0x%08x", addr, value));
  endtask

  task automatic cover_write_kept(bit [11:0] addr, bit [31:0] data, bit [31:0] kept);
    u_fw.write_refused(addr, data);
    u_fw.check_reg(addr, kept);
  endtask

  task automatic test_apb_errors();
    traffic_t t;
    bit [31:0] map_word;
    bit [31:0] timing_word;
    bit [11:0] store_addr;
    u_fw.defaults(1'b0);

    // Microcode store while the init routine runs
    store_addr = `KMC_REG_UCODE + 12'(4 * 63);
    fork
      boot();
      begin
        wait (u_fw.init_started);
        u_fw.write_refused(store_addr, ~u_fw.ucode[63]);
      end
    join
    u_fw.check_reg(store_addr, u_fw.ucode[63]);

    t = line_traffic(64'h0400_0000, 1 << 16, 60);
    t.ids = 8;
    /* verilator unroll_disable */
    for (int p = 0; p < NUM_PORTS; p++) start_traffic(p, t, 200 * scale, 6);

    // Offsets the map does not list
    cover_read_refused(12'h024);
    cover_read_refused(12'h03C);
    u_fw.write_refused(12'h028, 32'hFFFF_FFFF);
    cover_read_refused(12'h028);

    // Read-only registers
    cover_write_kept(`KMC_REG_ID, 32'h0, `KMC_ID_VALUE);
    u_fw.write_refused(`KMC_REG_STATUS, 32'hFFFF_FFFF);
    u_fw.write_refused(`KMC_REG_SWITCH_STATUS, 32'hFFFF_FFFF);

    // Active timing set and map after initialization
    u_fw.check_reg(`KMC_REG_STATUS, 32'h1, 32'h13);
    u_fw.read_reg(`KMC_REG_TSET0, timing_word);
    cover_write_kept(`KMC_REG_TSET0, ~timing_word, timing_word);
    u_fw.read_reg(`KMC_REG_MAP0, map_word);
    cover_write_kept(`KMC_REG_MAP0, ~map_word, map_word);

    wait_traffic();
  endtask

  `KMC_TOP_TEST("apb_errors", test_apb_errors())
