// AXI4 slave DRAM model

localparam bit [1:0] AXI_OKAY = 2'b00;
localparam bit [1:0] AXI_SLVERR = 2'b10;
localparam bit [1:0] AXI_DECERR = 2'b11;

// Error response for bursts touching an address range
class cw_tb_dram_error;
  bit [39:0] first;
  bit [39:0] last;
  bit [1:0] resp = AXI_SLVERR;
  int remaining = 1;
  bit on_read = 1;
  bit on_write = 1;
  int unsigned hits;
endclass

// Watches every burst, for scoreboards
class cw_tb_dram_observer;
  virtual function void wrote(bit [39:0] address, bit [127:0] data, bit [15:0] strobe,
                              bit [1:0] resp);
  endfunction

  virtual function void read(bit [4:0] id, bit [39:0] address, int unsigned beats, bit [1:0] resp);
  endfunction
endclass

class cw_tb_dram_burst;
  bit [4:0] id;
  bit [39:0] address;
  int unsigned beats;
  bit [1:0] resp;
  longint unsigned due;
  int unsigned beat;
  int presented = -1;
  bit [127:0] beat_data;
endclass

class cw_tb_dram;
  virtual cw_tb_axi_if vif;
  cw_tb_rng rng;
  cw_tb_dram_error errors[$];
  cw_tb_dram_observer observers[$];

  // nominal latencies in cycles, with random extra in random tests
  int unsigned read_latency = 32;
  int unsigned write_latency = 16;
  int unsigned read_jitter = 0;
  int unsigned write_jitter = 0;

  // chance that a ready or a response is held back in a cycle
  int unsigned ready_low_ppm = 0;
  int unsigned response_stall_ppm = 0;

  // pick among ready responses of different IDs at random
  bit reorder = 0;
  int unsigned max_outstanding = 32;
  bit fail_uninitialized_reads = 0;

  // put error_byte in every byte of a read beat answered with an error
  bit fill_error_beats = 0;
  bit [7:0] error_byte = 8'hee;

  int unsigned outstanding;
  int unsigned peak_outstanding;
  int unsigned read_bursts;
  int unsigned write_bursts;
  longint unsigned read_beats;
  longint unsigned write_beats;
  int unsigned error_responses;

  local bit [127:0] lines[longint unsigned];
  local cw_tb_dram_burst write_address[$];
  local bit [127:0] write_data[$];
  local bit [15:0] write_strobe[$];
  local bit write_last[$];
  local cw_tb_dram_burst write_response[$];
  local cw_tb_dram_burst read_pending[$];
  local cw_tb_dram_burst b_active;
  local cw_tb_dram_burst r_active;
  local longint unsigned cycle;

  function new(virtual cw_tb_axi_if bus, longint unsigned seed);
    this.vif = bus;
    rng = new(seed);
  endfunction

  local function void fail(string text);
    cw_tb_report::fail("dram", text);
  endfunction

  //--------------------------------------------------------------------------------------------
  // Backdoor

  // Contents of a line never written, so nothing relies on zeros
  function bit [127:0] fill_line(longint unsigned line);
    bit [127:0] value;
    for (int i = 0; i < 16; i++) value[8*i+:8] = 8'(line * 16 + i) ^ 8'h5a ^ 8'(line >> 8);
    return value;
  endfunction

  function bit [127:0] peek_line(bit [39:0] address);
    longint unsigned line = longint'(address >> 4);
    return lines.exists(line) ? lines[line] : fill_line(line);
  endfunction

  function bit written(bit [39:0] address);
    return lines.exists(longint'(address >> 4));
  endfunction

  function void poke_line(bit [39:0] address, bit [127:0] data, bit [15:0] strobe = '1);
    longint unsigned line = longint'(address >> 4);
    bit [127:0] value = peek_line(address);
    for (int i = 0; i < 16; i++) if (strobe[i]) value[8*i+:8] = data[8*i+:8];
    lines[line] = value;
  endfunction

  function void write_bytes(bit [39:0] address, const ref bytes_t data);
    foreach (data[i]) begin
      bit [ 39:0] at = address + 40'(i);
      bit [127:0] value = '0;
      value[8*at[3:0]+:8] = data[i];
      poke_line(at, value, 16'(1) << at[3:0]);
    end
  endfunction

  function bytes_t read_bytes(bit [39:0] address, int unsigned count);
    bytes_t data;
    for (int unsigned i = 0; i < count; i++) begin
      bit [ 39:0] at = address + 40'(i);
      bit [127:0] value = peek_line(at);
      data.push_back(value[8*at[3:0]+:8]);
    end
    return data;
  endfunction

  // Little-endian words, as the lanes place them
  function void write32(bit [39:0] address, bit [31:0] value);
    bytes_t data = {value[7:0], value[15:8], value[23:16], value[31:24]};
    write_bytes(address, data);
  endfunction

  function bit [31:0] read32(bit [39:0] address);
    bytes_t data = read_bytes(address, 4);
    return {data[3], data[2], data[1], data[0]};
  endfunction

  function void write64(bit [39:0] address, bit [63:0] value);
    write32(address, value[31:0]);
    write32(address + 4, value[63:32]);
  endfunction

  function bit [63:0] read64(bit [39:0] address);
    return {read32(address + 4), read32(address)};
  endfunction

  // Fail the next count bursts that touch a range
  function cw_tb_dram_error inject(bit [39:0] first, bit [39:0] last, bit [1:0] resp, int count = 1,
                                   bit on_read = 1, bit on_write = 1);
    cw_tb_dram_error error = new();
    if (resp != AXI_SLVERR && resp != AXI_DECERR) fail("an injected response must be an error");
    error.first = first;
    error.last = last;
    error.resp = resp;
    error.remaining = count;
    error.on_read = on_read;
    error.on_write = on_write;
    errors.push_back(error);
    return error;
  endfunction

  function bit idle();
    return outstanding == 0 && write_data.size() == 0;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Protocol

  local function void check_burst(string channel, bit [39:0] address, bit [7:0] length,
                                  bit [2:0] size, bit [1:0] burst);
    if (length > 15) fail($sformatf("%s burst of %0d beats", channel, length + 1));
    if (size != 3'd4) fail($sformatf("%s size %0d, not 16 bytes", channel, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d, not INCR", channel, burst));
    if (address[3:0] != 0)
      fail($sformatf("%s address 0x%010x not 16-byte aligned", channel, address));
    if ({1'b0, address[11:0]} + (13'(length) + 13'd1) * 13'd16 > 13'd4096)
      fail($sformatf("%s burst at 0x%010x of %0d beats crosses 4 KiB", channel, address, length + 1
           ));
  endfunction

  local function bit [1:0] error_for(bit [39:0] address, int unsigned beats, bit is_read);
    bit [39:0] last = address + 40'(16 * beats - 1);
    foreach (errors[i]) begin
      cw_tb_dram_error error = errors[i];
      if (error.remaining == 0 || is_read && !error.on_read || !is_read && !error.on_write)
        continue;
      if (last < error.first || address > error.last) continue;
      if (error.remaining > 0) error.remaining--;
      error.hits++;
      error_responses++;
      cw_tb_report::info(
          "dram", $sformatf(
          "%s error %0d injected at 0x%010x", is_read ? "read" : "write", error.resp, address), 1);
      return error.resp;
    end
    return AXI_OKAY;
  endfunction

  local function void count_outstanding();
    outstanding++;
    if (outstanding > peak_outstanding) peak_outstanding = outstanding;
    if (outstanding > max_outstanding)
      fail($sformatf("%0d bursts outstanding, limit %0d", outstanding, max_outstanding));
  endfunction

  // Join W beats to their AW in order, checking wlast
  local function void match_writes();
    while (write_address.size() > 0 && write_data.size() >= write_address[0].beats) begin
      cw_tb_dram_burst burst = write_address.pop_front();
      for (int unsigned beat = 0; beat < burst.beats; beat++) begin
        bit [127:0] data = write_data.pop_front();
        bit [15:0] strobe = write_strobe.pop_front();
        bit last = write_last.pop_front();
        bit [39:0] address = burst.address + 40'(16 * beat);
        if (last != (beat == burst.beats - 1))
          fail($sformatf(
               "wlast %0d on beat %0d of a %0d-beat burst at 0x%010x",
               last,
               beat,
               burst.beats,
               burst.address
               ));
        if (burst.resp == AXI_OKAY) poke_line(address, data, strobe);
        foreach (observers[i]) observers[i].wrote(address, data, strobe, burst.resp);
      end
      burst.due = cycle + write_latency + rng.range(0, write_jitter) - 1;
      write_response.push_back(burst);
    end

    // Data may lead its address, but not without limit
    if (write_data.size() > 256) fail("more than 256 W beats without a matching AW");
  endfunction

  // Oldest due response, or a random one among IDs whose older responses are done
  local function cw_tb_dram_burst pick(ref cw_tb_dram_burst pending[$]);
    int candidates[$];
    bit [31:0] seen_ids = 0;
    int chosen;
    cw_tb_dram_burst burst;
    foreach (pending[i]) begin
      if (seen_ids[pending[i].id]) continue;
      seen_ids[pending[i].id] = 1;
      if (pending[i].due <= cycle) candidates.push_back(i);
      if (!reorder) break;
    end
    if (candidates.size() == 0) return null;
    chosen = reorder ? candidates[rng.range(0, candidates.size()-1)] : candidates[0];
    burst  = pending[chosen];
    pending.delete(chosen);
    return burst;
  endfunction

  local function void reset_state();
    write_address.delete();
    write_data.delete();
    write_strobe.delete();
    write_last.delete();
    write_response.delete();
    read_pending.delete();
    b_active = null;
    r_active = null;
    outstanding = 0;
  endfunction

  task run();
    bit aw_held = 0;
    bit w_held = 0;
    bit ar_held = 0;
    logic [4:0] aw_id;
    logic [39:0] aw_address;
    logic [7:0] aw_length;
    logic [4:0] ar_id;
    logic [39:0] ar_address;
    logic [7:0] ar_length;
    logic [127:0] w_data;
    logic [15:0] w_strobe;
    logic w_last;

    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.rvalid  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      cycle++;

      // Abandon everything in reset
      if (!vif.rst_n) begin
        if (outstanding != 0 || write_data.size() != 0)
          cw_tb_report::info("dram", $sformatf("reset with %0d bursts outstanding", outstanding),
                             1);
        reset_state();
        aw_held = 0;
        w_held  = 0;
        ar_held = 0;
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.arready <= 1'b0;
        vif.bvalid  <= 1'b0;
        vif.rvalid  <= 1'b0;
        continue;
      end

      // Valid must hold, with its payload, until ready
      if ($isunknown(
              vif.awvalid
          ) || $isunknown(
              vif.wvalid
          ) || $isunknown(
              vif.arvalid
          ) || $isunknown(
              vif.bready
          ) || $isunknown(
              vif.rready
          ))
        fail("AXI valid or ready unknown");
      if (aw_held && (!vif.awvalid || vif.awid !== aw_id || vif.awaddr !== aw_address ||
                      vif.awlen !== aw_length))
        fail("AW changed before awready");
      if (ar_held && (!vif.arvalid || vif.arid !== ar_id || vif.araddr !== ar_address ||
                      vif.arlen !== ar_length))
        fail("AR changed before arready");
      if (w_held && (!vif.wvalid || vif.wdata !== w_data || vif.wstrb !== w_strobe ||
                     vif.wlast !== w_last))
        fail("W changed before wready");
      aw_held = vif.awvalid && !vif.awready;
      ar_held = vif.arvalid && !vif.arready;
      w_held = vif.wvalid && !vif.wready;
      aw_id = vif.awid;
      aw_address = vif.awaddr;
      aw_length = vif.awlen;
      ar_id = vif.arid;
      ar_address = vif.araddr;
      ar_length = vif.arlen;
      w_data = vif.wdata;
      w_strobe = vif.wstrb;
      w_last = vif.wlast;

      // Responses taken by the master
      if (vif.bvalid && vif.bready) begin
        b_active = null;
        outstanding--;
      end
      if (vif.rvalid && vif.rready) begin
        r_active.beat++;
        read_beats++;
        if (r_active.beat == r_active.beats) begin
          r_active = null;
          outstanding--;
        end
      end

      // Requests accepted
      if (vif.awvalid && vif.awready) begin
        cw_tb_dram_burst burst = new();
        if ($isunknown({vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst}))
          fail("AW fields unknown");
        check_burst("write", vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
        burst.id = vif.awid;
        burst.address = vif.awaddr;
        burst.beats = int'(vif.awlen) + 1;
        burst.resp = error_for(burst.address, burst.beats, 0);
        write_address.push_back(burst);
        write_bursts++;
        count_outstanding();
      end
      if (vif.wvalid && vif.wready) begin
        if ($isunknown(vif.wstrb) || $isunknown(vif.wlast)) fail("W control unknown");
        for (int i = 0; i < 16; i++)
        if (vif.wstrb[i] && $isunknown(vif.wdata[8*i+:8])) fail("W data unknown under strobe");
        write_data.push_back(vif.wdata);
        write_strobe.push_back(vif.wstrb);
        write_last.push_back(vif.wlast);
        write_beats++;
      end
      if (vif.arvalid && vif.arready) begin
        cw_tb_dram_burst burst = new();
        if ($isunknown({vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst}))
          fail("AR fields unknown");
        check_burst("read", vif.araddr, vif.arlen, vif.arsize, vif.arburst);
        burst.id = vif.arid;
        burst.address = vif.araddr;
        burst.beats = int'(vif.arlen) + 1;
        burst.resp = error_for(burst.address, burst.beats, 1);
        burst.due = cycle + read_latency + rng.range(0, read_jitter) - 1;
        if (fail_uninitialized_reads && burst.resp == AXI_OKAY)
          for (int unsigned beat = 0; beat < burst.beats; beat++)
          if (!written(burst.address + 40'(16 * beat)))
            fail($sformatf("read of unwritten DRAM at 0x%010x", burst.address + 40'(16 * beat)));
        foreach (observers[i]) observers[i].read(burst.id, burst.address, burst.beats, burst.resp);
        read_pending.push_back(burst);
        read_bursts++;
        count_outstanding();
      end
      match_writes();

      // Present the next responses
      if (b_active == null && !rng.chance(response_stall_ppm)) b_active = pick(write_response);
      if (r_active == null && !rng.chance(response_stall_ppm)) r_active = pick(read_pending);
      if (b_active != null) begin
        vif.bvalid <= 1'b1;
        vif.bid    <= b_active.id;
        vif.bresp  <= b_active.resp;
      end else vif.bvalid <= 1'b0;
      if (r_active != null) begin
        vif.rvalid <= 1'b1;
        vif.rid    <= r_active.id;
        if (r_active.presented != int'(r_active.beat)) begin
          r_active.presented = r_active.beat;
          r_active.beat_data = fill_error_beats && r_active.resp != AXI_OKAY ? {16{error_byte}} :
              peek_line(r_active.address + 40'(16 * r_active.beat));
        end
        vif.rdata <= r_active.beat_data;
        vif.rresp <= r_active.resp;
        vif.rlast <= r_active.beat == r_active.beats - 1;
      end else vif.rvalid <= 1'b0;

      // Ready with optional backpressure
      vif.awready <= !rng.chance(ready_low_ppm);
      vif.wready  <= !rng.chance(ready_low_ppm);
      vif.arready <= !rng.chance(ready_low_ppm);
    end
  endtask
endclass
