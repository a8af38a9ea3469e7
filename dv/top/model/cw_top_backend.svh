// Flash backend model

// One command as the backend read it
class cw_top_backend_command;
  int unsigned index;
  backend_sqe_t entry;
  bytes_t write_data;
  longint unsigned doorbell_cycle;
  int unsigned doorbell_number;
  longint unsigned due;
  bit stale;
endclass

// Told of every command and completion, for scoreboards
class cw_top_backend_listener;
  virtual function void submitted(cw_top_backend_command command);
  endfunction

  virtual function void completed(cw_top_backend_command command);
  endfunction
endclass

class cw_top_backend extends cw_tb_dram_observer;
  cw_tb_dram dram;
  cw_top_apb apb;
  cw_top_layout layout;
  virtual cw_tb_axi_if vif;
  cw_tb_rng rng;
  cw_top_backend_listener listeners[$];

  // latency in cycles from the doorbell to the completion
  int unsigned min_latency = 100;
  int unsigned max_latency = 400;
  bit [15:0] epoch = 16'h0001;
  bit [7:0] error_status;
  int unsigned error_ppm;

  // flash contents written by WRITE commands, per namespace and block
  bytes_t flash[bit [79:0]];

  int unsigned commands;
  int unsigned reads;
  int unsigned writes;
  int unsigned completions;
  int unsigned stale_completions;
  longint unsigned doorbell_aw_cycles[$];
  longint unsigned cq_doorbell_cycles[$];

  local int unsigned sq_head;
  local int unsigned cq_tail;
  local bit [31:0] doorbell_values[$];
  local longint unsigned doorbell_times[$];
  local int unsigned doorbell_numbers[$];
  local cw_top_backend_command pending[$];
  local cw_top_backend_command stale[$];
  local longint unsigned line_done[longint unsigned];
  local bit [39:0] aw_address[32][$];
  local int unsigned aw_beats[32][$];
  local longint unsigned cycle;

  function new(cw_tb_dram dram_model, cw_top_apb apb_master, cw_top_layout dram_layout,
               virtual cw_tb_axi_if port, longint unsigned seed);
    dram = dram_model;
    apb = apb_master;
    layout = dram_layout;
    vif = port;
    rng = new(seed);
    dram.observers.push_back(this);
  endfunction

  local function void fail(string text);
    cw_tb_report::fail("backend", text);
  endfunction

  // Deterministic contents of a block never written
  static function bit [7:0] pattern(bit [15:0] namespace_id, bit [63:0] lba, int unsigned offset);
    return 8'(lba * 64'd131 + 64'(offset) * 64'd7 + (lba >> 8) + 64'(namespace_id)) ^ 8'(offset >> 8) ^
        8'h3c;
  endfunction

  function bytes_t read_flash(bit [15:0] namespace_id, bit [63:0] lba, int unsigned bytes);
    bytes_t data;
    int unsigned block_size = 1 << layout.lun_block_shift;
    for (int unsigned offset = 0; offset < bytes; offset++) begin
      bit [63:0] block = lba + 64'(offset / block_size);
      bit [79:0] key = {namespace_id, block};
      int unsigned in_block = offset % block_size;
      data.push_back(flash.exists(key) ? flash[key][in_block] : pattern(
                     namespace_id, block, in_block));
    end
    return data;
  endfunction

  local function void write_flash(bit [15:0] namespace_id, bit [63:0] lba, const ref bytes_t data);
    int unsigned block_size = 1 << layout.lun_block_shift;
    for (int unsigned block = 0; block * block_size < data.size(); block++) begin
      bytes_t contents;
      for (int unsigned i = 0; i < block_size; i++) contents.push_back(data[block*block_size+i]);
      flash[{namespace_id, lba+64'(block)}] = contents;
    end
  endfunction

  //--------------------------------------------------------------------------------------------
  // Bus watch

  virtual function void wrote(bit [39:0] address, bit [127:0] data, bit [15:0] strobe,
                              bit [1:0] resp);
    bit [39:0] doorbell = layout.backend_sq_doorbell;
    if (address[39:4] != doorbell[39:4]) return;
    for (int i = 0; i < cw_top_regs::DoorbellBytes; i++)
    if (!strobe[doorbell[3:0]+i]) fail($sformatf("doorbell write with strobe 0x%04x", strobe));
    if (resp != AXI_OKAY) return;
    doorbell_values.push_back({16'h0, data[8*doorbell[3:0]+:16]});
  endfunction

  // Track AW and B of every write, so each line knows when its write completed
  task watch();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!vif.rst_n) begin
        foreach (aw_address[i]) begin
          aw_address[i].delete();
          aw_beats[i].delete();
        end
        continue;
      end
      if (vif.awvalid && vif.awready) begin
        aw_address[vif.awid].push_back(vif.awaddr);
        aw_beats[vif.awid].push_back(int'(vif.awlen) + 1);
        if (vif.awaddr[39:4] == layout.backend_sq_doorbell[39:4]) begin
          doorbell_times.push_back(cycle);
          doorbell_numbers.push_back(doorbell_aw_cycles.size());
          doorbell_aw_cycles.push_back(cw_tb_time::cycle);
        end
      end
      if (vif.bvalid && vif.bready && aw_address[vif.bid].size() > 0) begin
        bit [39:0] address = aw_address[vif.bid].pop_front();
        int unsigned beats = aw_beats[vif.bid].pop_front();
        for (int unsigned beat = 0; beat < beats; beat++)
        line_done[longint'((address>>4)+40'(beat))] = cycle;
      end
    end
  endtask

  //--------------------------------------------------------------------------------------------
  // Commands

  local function cw_top_backend_command fetch(int unsigned index, longint unsigned doorbell_cycle);
    cw_top_backend_command command = new();
    bit [39:0] address = layout.backend_sq_base + 40'(index * 64);
    bytes_t raw;
    command.index = index;
    command.doorbell_cycle = doorbell_cycle;

    // The entry's write must have completed before the doorbell was issued
    for (int line = 0; line < 4; line++) begin
      longint unsigned key = longint'((address >> 4) + 40'(line));
      if (!line_done.exists(key) || line_done[key] >= doorbell_cycle)
        fail($sformatf(
             "submission entry %0d line %0d not written back before its doorbell", index, line));
    end
    raw = dram.read_bytes(address, 64);
    command.entry = backend_sqe_t'(cw_top_bytes::to_bits(raw, 0, 64));
    return command;
  endfunction

  local function void check_entry(cw_top_backend_command command);
    backend_sqe_t entry = command.entry;
    int unsigned  block_size = 1 << entry.block_shift;
    if (entry.opcode != BE_OP_READ && entry.opcode != BE_OP_WRITE)
      fail($sformatf("entry %0d opcode 0x%02x", command.index, entry.opcode));
    if (entry.tag.epoch != epoch)
      fail($sformatf(
           "entry %0d carries epoch %0d, expected %0d", command.index, entry.tag.epoch, epoch));
    if (entry.buffer_addr != layout.task_buffer(entry.tag.task_index))
      fail($sformatf(
           "entry %0d buffer 0x%010x, task %0d has 0x%010x",
           command.index,
           entry.buffer_addr,
           entry.tag.task_index,
           layout.task_buffer(
               entry.tag.task_index
           )
           ));
    if (entry.block_shift != layout.lun_block_shift || entry.namespace_id != layout.lun_namespace)
      fail($sformatf(
           "entry %0d namespace %0d block shift %0d",
           command.index,
           entry.namespace_id,
           entry.block_shift
           ));
    if (entry.byte_count != 32'(entry.blocks) * block_size)
      fail($sformatf(
           "entry %0d byte count %0d for %0d blocks", command.index, entry.byte_count, entry.blocks
           ));
    if (entry.byte_count > (1 << layout.task_buffer_shift))
      fail($sformatf(
           "entry %0d byte count %0d exceeds the task buffer", command.index, entry.byte_count));
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;

      // New submissions
      while (doorbell_values.size() > 0 && doorbell_times.size() > 0) begin
        bit [31:0] tail = doorbell_values.pop_front();
        longint unsigned doorbell_cycle = doorbell_times.pop_front();
        int unsigned doorbell_number = doorbell_numbers.pop_front();
        int unsigned size = 1 << layout.backend_sq_shift;
        int unsigned new_tail = tail & (size - 1);
        while (sq_head != new_tail) begin
          cw_top_backend_command command = fetch(sq_head, doorbell_cycle);
          command.doorbell_number = doorbell_number;
          check_entry(command);
          if (command.entry.opcode == BE_OP_WRITE) begin
            command.write_data =
                dram.read_bytes(command.entry.buffer_addr, command.entry.byte_count);
            writes++;
          end else reads++;
          command.due = cycle + rng.range(min_latency, max_latency);
          commands++;
          foreach (listeners[i]) listeners[i].submitted(command);
          pending.push_back(command);
          sq_head = (sq_head + 1) & (size - 1);
        end
      end

      // Due completions
      begin
        int count = 0;
        for (int i = 0; i < pending.size();) begin
          if (pending[i].due <= cycle) begin
            complete(pending[i]);
            pending.delete(i);
            count++;
          end else i++;
        end
        if (count > 0) ring_cq();
      end
    end
  endtask

  local function void complete(cw_top_backend_command command);
    backend_sqe_t entry = command.entry;
    backend_cqe_t completion = '0;
    bit [39:0] address = layout.backend_cq_base + 40'(cq_tail * 16);
    bytes_t raw;
    if (!command.stale) begin
      if (entry.opcode == BE_OP_READ) begin
        bytes_t data = read_flash(entry.namespace_id, entry.lba, entry.byte_count);
        dram.write_bytes(entry.buffer_addr, data);
      end else write_flash(entry.namespace_id, entry.lba, command.write_data);
    end
    completion.tag = entry.tag;
    completion.status = error_ppm != 0 && rng.chance(error_ppm) ? error_status : 8'h00;
    completion.sq_head = 16'(sq_head);
    raw = cw_top_bytes::from_bits(1024'(completion), 16);
    dram.write_bytes(address, raw);
    cq_tail = (cq_tail + 1) & ((1 << layout.backend_cq_shift) - 1);
    completions++;
    if (command.stale) stale_completions++;
    foreach (listeners[i]) listeners[i].completed(command);
  endfunction

  local task ring_cq();
    apb.write(RegBeCqDoorbell, cq_tail);
    cq_doorbell_cycles.push_back(apb.last_done_cycle);
  endtask

  // Block reset: forget the rings; commands in flight either vanish or complete late with their
  // old epoch into the new ring
  function void reset(bit complete_stale);
    sq_head = 0;
    cq_tail = 0;
    doorbell_values.delete();
    doorbell_times.delete();
    doorbell_numbers.delete();
    foreach (pending[i]) begin
      if (!complete_stale) continue;
      pending[i].stale = 1;
      stale.push_back(pending[i]);
    end
    pending.delete();
    line_done.delete();
  endfunction

  // Deliver the stale completions into the new ring, then the backend counts as drained
  task flush_stale();
    if (stale.size() == 0) return;
    foreach (stale[i]) complete(stale[i]);
    stale.delete();
    ring_cq();
  endtask

  function int unsigned outstanding();
    return pending.size();
  endfunction

  // Ring positions as the backend sees them: the last submission tail rung, its own completion tail
  function int unsigned submission_tail();
    return sq_head;
  endfunction

  function int unsigned completion_tail();
    return cq_tail;
  endfunction
endclass
