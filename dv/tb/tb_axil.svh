// AXI4-Lite master with random valid delays, ready stalls and address/data order.
class tb_axil;
  localparam int TIMEOUT_CYCLES = 5000;  // longer than the slowest window access
  virtual tb_if vif;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_delay;  // cycles before a valid rises
  int unsigned stall_percent;  // chance of a ready held low per cycle
  bit random_timing;
  longint unsigned last_write_addr_cycle;
  longint unsigned last_write_data_cycle;
  longint unsigned last_read_addr_cycle;
  longint unsigned last_write_resp_cycle;
  longint unsigned last_read_resp_cycle;
  int unsigned writes_done;
  int unsigned reads_done;

  function new(virtual tb_if vif);
    this.vif = vif;
    write_lock = new(1);
    read_lock = new(1);
    max_delay = 3;
    stall_percent = 30;
    random_timing = 1;
  endfunction

  // Handshakes are taken at the rising edge from the values that the engine samples there, and
  // valid drops in the same time step. A request raised at any point of a cycle, a falling edge
  // included, is then taken exactly once.
  task wait_handshake(ref logic valid, ref logic ready, input string name,
                      output longint unsigned cycle);
    for (int waited = 0;; waited++) begin
      @(posedge vif.clk);
      if (valid && ready) break;
      if (waited == TIMEOUT_CYCLES)
        $fatal(1, "[axi] %s stayed low for %0d cycles", name, TIMEOUT_CYCLES);
    end
    cycle = vif.cyc;
  endtask

  function int unsigned pick_delay();
    if (!random_timing) return 0;
    if ($urandom_range(99) < 50) return 0;
    return $urandom_range(max_delay);
  endfunction

  function bit pick_ready();
    if (!random_timing) return 1;
    return $urandom_range(99) >= stall_percent;
  endfunction

  task idle_bus();
    vif.awvalid <= 0;
    vif.wvalid  <= 0;
    vif.bready  <= 0;
    vif.arvalid <= 0;
    vif.rready  <= 0;
    vif.awaddr  <= '0;
    vif.araddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.awprot  <= '0;
    vif.arprot  <= '0;
  endtask

  // Every task returns right at the clock edge of its last handshake.
  task write(input bit [19:0] addr, input bit [31:0] data, input bit [3:0] strb,
             output bit [1:0] resp, input bit no_delay = 0);
    int unsigned address_delay;
    int unsigned data_delay;
    write_lock.get();
    address_delay = no_delay ? 0 : pick_delay();
    data_delay = no_delay ? 0 : pick_delay();
    fork
      begin
        repeat (address_delay) @(posedge vif.clk);
        vif.awvalid <= 1;
        vif.awaddr  <= addr;
        vif.awprot  <= 3'($urandom);
        wait_handshake(vif.awvalid, vif.awready, "awready", last_write_addr_cycle);
        vif.awvalid <= 0;
      end
      begin
        repeat (data_delay) @(posedge vif.clk);
        vif.wvalid <= 1;
        vif.wdata  <= data;
        vif.wstrb  <= strb;
        wait_handshake(vif.wvalid, vif.wready, "wready", last_write_data_cycle);
        vif.wvalid <= 0;
      end
    join
    vif.bready <= pick_ready();
    for (int waited = 0;; waited++) begin
      @(posedge vif.clk);
      if (vif.bvalid && vif.bready) break;
      if (waited == TIMEOUT_CYCLES) $fatal(1, "[axi] no write response to 0x%05x", addr);
      vif.bready <= pick_ready();
    end
    resp = vif.bresp;
    last_write_resp_cycle = vif.cyc;
    vif.bready <= 0;
    writes_done++;
    write_lock.put();
  endtask

  task read(input bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp,
            input bit no_delay = 0);
    read_lock.get();
    if (!no_delay) repeat (pick_delay()) @(posedge vif.clk);
    vif.arvalid <= 1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'($urandom);
    wait_handshake(vif.arvalid, vif.arready, "arready", last_read_addr_cycle);
    vif.arvalid <= 0;
    vif.rready  <= pick_ready();
    for (int waited = 0;; waited++) begin
      @(posedge vif.clk);
      if (vif.rvalid && vif.rready) break;
      if (waited == TIMEOUT_CYCLES) $fatal(1, "[axi] no read response from 0x%05x", addr);
      vif.rready <= pick_ready();
    end
    data = vif.rdata;
    resp = vif.rresp;
    last_read_resp_cycle = vif.cyc;
    vif.rready <= 0;
    reads_done++;
    read_lock.put();
  endtask
endclass
