// AXI bookkeeping and stop triggers of the quiesce rounds

// DRAM accesses a stop can be aimed at
typedef enum int unsigned {
  AIM_NONE,
  AIM_TX_RING_WRITE,
  AIM_BUFFER_WRITE,
  AIM_BUFFER_READ,
  AIM_REASSEMBLY,
  AIM_COMPLETION
} quiesce_aim_e;

// Counts every burst on the m_axi pins from its address handshake to its last response, and
// records any request valid raised while the block reports idle
class quiesce_axi_monitor;
  virtual cw_tb_axi_if vif;
  cw_top_layout layout;

  int ar_open[32];
  int aw_open[32];
  longint w_owed;
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned last_request;
  longint unsigned last_response;

  // handshakes of each aimed kind, for the stop trigger
  longint unsigned hits[AIM_COMPLETION+1];

  // request valids seen while watching
  bit watching;
  int unsigned violations;
  string first_violation;

  function new(virtual cw_tb_axi_if port, cw_top_layout dram_layout);
    vif = port;
    layout = dram_layout;
    clear();
  endfunction

  function void clear();
    foreach (ar_open[id]) begin
      ar_open[id] = 0;
      aw_open[id] = 0;
    end
    w_owed = 0;
    foreach (hits[kind]) hits[kind] = 0;
  endfunction

  function int unsigned reads_open();
    int unsigned count = 0;
    foreach (ar_open[id]) count += ar_open[id];
    return count;
  endfunction

  function int unsigned writes_open();
    int unsigned count = 0;
    foreach (aw_open[id]) count += aw_open[id];
    return count;
  endfunction

  // Reads without their last beat, writes without their B, and W beats owed or sent ahead
  function string open_text();
    string text = $sformatf("%0d reads and %0d writes open, %0d W beats owed", reads_open(),
                            writes_open(), w_owed);
    foreach (ar_open[id]) if (ar_open[id] != 0) text = {text, $sformatf(", ARID %0d: %0d", id, ar_open[id])};
    foreach (aw_open[id]) if (aw_open[id] != 0) text = {text, $sformatf(", AWID %0d: %0d", id, aw_open[id])};
    return text;
  endfunction

  function bit settled();
    return reads_open() == 0 && writes_open() == 0 && w_owed == 0;
  endfunction

  local function bit in_region(bit [39:0] address, bit [39:0] base, bit [39:0] size);
    return address >= base && address < base + size;
  endfunction

  // Sort an address into the kinds a stop is aimed at
  local function void count_hit(bit write, bit [39:0] address);
    if (write && in_region(address, layout.tx_ring_base, 40'h0100_0000))
      hits[AIM_TX_RING_WRITE]++;
    if (layout.in_task_buffers(address)) begin
      if (write) hits[AIM_BUFFER_WRITE]++;
      else hits[AIM_BUFFER_READ]++;
    end
    if (in_region(address, layout.reassembly_base, 40'h0100_0000)) hits[AIM_REASSEMBLY]++;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        clear();
        continue;
      end

      // Requests raised while the block claims to be idle
      if (watching && (vif.arvalid || vif.awvalid || vif.wvalid)) begin
        if (violations == 0)
          first_violation = $sformatf(
              "cycle %0d: arvalid %0b (0x%010x) awvalid %0b (0x%010x) wvalid %0b",
              cw_tb_time::cycle, vif.arvalid, vif.araddr, vif.awvalid, vif.awaddr, vif.wvalid);
        violations++;
      end

      // Address and data handshakes
      if (vif.arvalid && vif.arready) begin
        ar_open[vif.arid]++;
        reads++;
        last_request = cw_tb_time::cycle;
        count_hit(0, vif.araddr);
      end
      if (vif.awvalid && vif.awready) begin
        aw_open[vif.awid]++;
        w_owed += longint'(vif.awlen) + 1;
        writes++;
        last_request = cw_tb_time::cycle;
        count_hit(1, vif.awaddr);
      end
      if (vif.wvalid && vif.wready) w_owed--;

      // Responses
      if (vif.rvalid && vif.rready && vif.rlast) begin
        if (ar_open[vif.rid] == 0)
          cw_tb_report::fail("axi_monitor", $sformatf("last R beat of ID %0d without an AR", vif.rid));
        ar_open[vif.rid]--;
        last_response = cw_tb_time::cycle;
      end
      if (vif.bvalid && vif.bready) begin
        if (aw_open[vif.bid] == 0)
          cw_tb_report::fail("axi_monitor", $sformatf("B of ID %0d without an AW", vif.bid));
        aw_open[vif.bid]--;
        last_response = cw_tb_time::cycle;
      end
    end
  endtask
endclass

// Counts backend completions, so a stop can be aimed at one
class quiesce_completion_count extends cw_top_backend_listener;
  quiesce_axi_monitor monitor;

  function new(quiesce_axi_monitor axi_monitor);
    monitor = axi_monitor;
  endfunction

  virtual function void completed(cw_top_backend_command command);
    monitor.hits[AIM_COMPLETION]++;
  endfunction
endclass
