// Register layer: named accesses, response checks, stream table and result reads.
class tb_regs;
  tb_axil bus;
  virtual tb_if vif;

  function new(tb_axil bus, virtual tb_if vif);
    this.bus = bus;
    this.vif = vif;
  endfunction

  task write(input bit [19:0] addr, input bit [31:0] data, input bit [1:0] expect_resp = RESP_OKAY,
             input bit no_delay = 0);
    bit [1:0] resp;
    bus.write(addr, data, 4'hF, resp, no_delay);
    tb_report::check(
        resp == expect_resp, $sformatf(
        "write 0x%05x = 0x%08x: response %0d, expected %0d", addr, data, resp, expect_resp));
  endtask

  task read(input bit [19:0] addr, output bit [31:0] data, input bit [1:0] expect_resp = RESP_OKAY,
            input bit no_delay = 0);
    bit [1:0] resp;
    bus.read(addr, data, resp, no_delay);
    tb_report::check(resp == expect_resp, $sformatf(
                     "read 0x%05x: response %0d, expected %0d", addr, resp, expect_resp));
    if (resp == RESP_SLVERR)
      tb_report::check(data == 0, $sformatf("read 0x%05x with SLVERR returned 0x%08x", addr, data));
  endtask

  task check_read(input bit [19:0] addr, input bit [31:0] expected, input bit [31:0] mask = '1,
                  input string name = "", input bit no_delay = 0);
    bit [31:0] data;
    read(addr, data, RESP_OKAY, no_delay);
    tb_report::check(
        (data & mask) == (expected & mask), $sformatf(
        "%s at 0x%05x reads 0x%08x, expected 0x%08x (mask 0x%08x)", name, addr, data, expected, mask
        ));
  endtask

  task read64(input bit [19:0] addr, output bit [63:0] value);
    bit [31:0] low;
    bit [31:0] high;
    read(addr, low);
    read(addr + 4, high);
    value = {high, low};
  endtask

  // STREAM TABLE
  task write_stream(int stream, tb_stream_cfg cfg);
    for (int w = 0; w < 32; w++)
      write(STREAM_TABLE_BASE + 20'(stream * STREAM_STRIDE + 4 * w), cfg.word[w]);
    if (cfg.sched_ext_on)
      for (int w = 0; w < SCHED_EXT_WORDS; w++)
        write(STREAM_EXT_BASE + 20'(stream * STREAM_STRIDE + 4 * w), cfg.sched_ext[w]);
  endtask

  task wait_commit_idle(int limit = 20000);
    bit [31:0] status;
    int polls = 0;
    do begin
      read(REG_STATUS, status);
      polls++;
    end while (status[0] && polls < limit);
    tb_report::check(!status[0], "STATUS.COMMIT_BUSY never cleared");
  endtask

  task commit_streams();
    write(REG_CMD, CMD_STREAM_COMMIT);
    wait_commit_idle();
  endtask

  task stream_cmd(int stream, int op, bit all = 0, bit [1:0] expect_resp = RESP_OKAY);
    write(REG_STREAM_CMD, {15'd0, all, 6'd0, 2'(op), 8'(stream)}, expect_resp);
  endtask

  task set_start_key(longint unsigned key);
    write(REG_START_KEY_LO, key[31:0]);
    write(REG_START_KEY_HI, {16'd0, key[47:32]});
  endtask

  // PORT COUNTERS
  task snapshot_counters(output bit [63:0] value[PC_COUNT]);
    write(REG_CMD, CMD_SNAPSHOT);
    for (int i = 0; i < PC_COUNT; i++) read64(REG_PORT_COUNTERS + 20'(8 * i), value[i]);
  endtask

  // RESULT WINDOW
  function bit [19:0] result_addr(int stream, int word);
    return RESULTS_BASE + 20'(stream * STREAM_STRIDE + 4 * word);
  endfunction
endclass
