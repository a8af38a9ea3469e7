// MAC receive driver and transmit monitor

// Drives frames into the block's receive stream
class cw_tb_mac_rx_driver extends cw_tb_frame_sink;
  virtual cw_tb_axis_if vif;
  cw_tb_rng rng;
  cw_tb_pcap pcap;
  cw_tb_impairment_log log;

  // sees every frame offered to the block
  cw_tb_frame_sink tap;

  // idle cycles between frames, and random lane filler past tkeep
  int unsigned min_gap = 3;
  int unsigned max_extra_gap = 0;
  bit fill_unused_lanes = 1;

  int unsigned frames_sent;
  int unsigned frames_lost_in_reset;
  longint unsigned bytes_sent;

  local cw_tb_frame pending[$];
  local cw_tb_frame current;
  local int beat;

  function new(virtual cw_tb_axis_if bus, longint unsigned seed);
    this.vif = bus;
    rng = new(seed);
  endfunction

  virtual function void put(cw_tb_frame frame);
    if (frame.data.size() == 0) cw_tb_report::fail("mac_rx", "empty frame");
    if (tap != null) tap.put(frame);
    pending.push_back(frame);
  endfunction

  function bit idle();
    return pending.size() == 0 && current == null;
  endfunction

  function int unsigned backlog();
    return pending.size();
  endfunction

  // Start the next frame at once. Called from the edge that ends reset, it offers the frame in the
  // first cycle with rst_n high, which the clocked loop reaches only one cycle later.
  function void offer_now();
    if (current != null || pending.size() == 0) return;
    current = pending.pop_front();
    beat = 0;
    drive_beat(beat);
  endfunction

  // Place one beat of the current frame on the bus
  local function void drive_beat(int index);
    bit [63:0] data;
    bit [7:0] keep;
    int offset = index * 8;
    bit last = offset + 8 >= current.data.size();
    for (int lane = 0; lane < 8; lane++) begin
      if (offset + lane < current.data.size()) begin
        data[8*lane+:8] = current.data[offset+lane];
        keep[lane] = 1'b1;
      end else begin
        data[8*lane+:8] = fill_unused_lanes ? 8'(rng.next32()) : 8'h00;
        keep[lane] = 1'b0;
      end
    end
    vif.tdata  <= data;
    vif.tkeep  <= keep;
    vif.tlast  <= last;
    vif.tuser  <= last && current.error;
    vif.tvalid <= 1'b1;
  endfunction

  task run();
    int unsigned idle_cycles = 0;
    int unsigned gap = min_gap;
    fork
      cw_tb_time::run(vif);
    join_none
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= 1'b0;
    vif.tkeep  <= '0;
    vif.tdata  <= '0;
    forever begin
      @(posedge vif.clk);

      // Abandon a frame cut by reset
      // Log it as a drop, because it is missing from the capture and the initiator's later
      // segments leave a gap there.
      if (!vif.rst_n) begin
        if (current != null) begin
          frames_lost_in_reset++;
          cw_tb_report::info("mac_rx", $sformatf("frame %0d cut by reset", current.id));
          if (log != null)
            log.note("i2t", "drop", current, cw_tb_impairment_log::describe(current), "cause=reset");
          current = null;
        end
        vif.tvalid <= 1'b0;
        idle_cycles = gap;
        continue;
      end

      // Advance on an accepted beat
      if (current != null && vif.tvalid && vif.tready) begin
        if ((beat + 1) * 8 >= current.data.size()) begin
          current.stamp = cw_tb_time::ns();
          if (pcap != null && !current.error) begin
            current.pcap_index = pcap.write(current.data, current.stamp);
            if (current.impaired && log != null)
              log.note("i2t", "capture", current, cw_tb_impairment_log::describe(current));
          end
          frames_sent++;
          bytes_sent += current.data.size();
          current = null;
          idle_cycles = 0;
          gap = min_gap + rng.range(0, max_extra_gap);
        end else beat++;
      end

      // Hold the gap, then start the next frame
      if (current == null) begin
        if (idle_cycles < gap || pending.size() == 0) begin
          if (idle_cycles < gap) idle_cycles++;
          vif.tvalid <= 1'b0;
          vif.tlast  <= 1'b0;
          vif.tuser  <= 1'b0;
          continue;
        end
        current = pending.pop_front();
        beat = 0;
      end
      drive_beat(beat);
    end
  endtask
endclass

// Receives the block's transmit stream and checks its rules
class cw_tb_mac_tx_monitor;
  virtual cw_tb_axis_if vif;
  cw_tb_rng rng;
  cw_tb_pcap pcap;
  cw_tb_impairment_log log;
  cw_tb_frame_sink sink;

  // tready closes for close_cycles after every frame (FCS, gap and preamble)
  int unsigned close_cycles = 3;
  int unsigned backpressure_ppm = 0;
  bit forbid_underrun = 1;
  int unsigned max_frame = 9018 + 4;

  int unsigned frames_received;
  int unsigned frames_aborted;
  int unsigned frames_lost_in_reset;
  longint unsigned bytes_received;
  longint unsigned busy_cycles;

  function new(virtual cw_tb_axis_if bus, longint unsigned seed);
    this.vif = bus;
    rng = new(seed);
  endfunction

  local function void fail(string text);
    cw_tb_report::fail("mac_tx", text);
  endfunction

  task run();
    bytes_t data;
    int unsigned closed = 0;
    bit in_frame = 0;
    bit held = 0;
    logic [63:0] held_data;
    logic [7:0] held_keep;
    logic held_last;
    logic held_user;
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);

      // Forget a frame cut by reset
      // Log its bytes so far as a drop, because the capture never sees it.
      if (!vif.rst_n) begin
        if (in_frame) begin
          frames_lost_in_reset++;
          cw_tb_report::info("mac_tx", "frame cut by reset");
          if (log != null) begin
            cw_tb_frame frame = new();
            frame.data = data;
            log.note("t2i", "drop", frame, cw_tb_impairment_log::describe(frame),
                     $sformatf("cause=reset bytes=%0d", data.size()));
          end
        end
        data.delete();
        in_frame = 0;
        held = 0;
        vif.tready <= 1'b1;
        continue;
      end

      // Check the handshake rules
      if ($isunknown(vif.tvalid)) fail("tvalid unknown");
      if (held) begin
        if (!vif.tvalid) fail("tvalid dropped before tready");
        if (vif.tdata !== held_data || vif.tkeep !== held_keep || vif.tlast !== held_last ||
            vif.tuser !== held_user)
          fail("payload changed while waiting for tready");
      end
      if (in_frame && !vif.tvalid && forbid_underrun)
        fail($sformatf("underrun inside a frame after %0d bytes", data.size()));

      if (vif.tvalid) begin
        if ($isunknown(vif.tkeep) || $isunknown(vif.tlast) || $isunknown(vif.tuser))
          fail("control unknown while tvalid");
        for (int lane = 0; lane < 8; lane++)
        if (vif.tkeep[lane] && $isunknown(vif.tdata[8*lane+:8]))
          fail($sformatf("data lane %0d unknown", lane));
      end

      // Collect an accepted beat
      held = vif.tvalid && !vif.tready;
      held_data = vif.tdata;
      held_keep = vif.tkeep;
      held_last = vif.tlast;
      held_user = vif.tuser;
      if (vif.tvalid && vif.tready) begin
        busy_cycles++;
        if (vif.tkeep == 0) fail("tkeep zero");
        if (!vif.tlast && vif.tkeep != 8'hff) fail("partial tkeep before tlast");
        if (((vif.tkeep + 8'd1) & vif.tkeep) != 0) fail("tkeep not contiguous from lane 0");
        for (int lane = 0; lane < 8; lane++)
        if (vif.tkeep[lane]) data.push_back(vif.tdata[8*lane+:8]);
        in_frame = 1;
        if (data.size() > max_frame) fail($sformatf("frame longer than %0d bytes", max_frame));
        if (vif.tlast) begin
          in_frame = 0;
          closed   = close_cycles;
          if (vif.tuser) begin
            frames_aborted++;
            cw_tb_report::info("mac_tx", $sformatf("frame of %0d bytes aborted", data.size()));
          end else begin
            cw_tb_frame frame = new();
            if (data.size() < 14) fail($sformatf("runt frame of %0d bytes", data.size()));
            frame.data  = data;
            frame.stamp = cw_tb_time::ns();
            if (pcap != null) frame.pcap_index = pcap.write(frame.data, frame.stamp);
            frames_received++;
            bytes_received += data.size();
            if (sink != null) sink.put(frame);
          end
          data.delete();
        end
      end

      // Drive tready for the next cycle
      if (closed > 0) begin
        closed--;
        vif.tready <= 1'b0;
      end else vif.tready <= !rng.chance(backpressure_ppm);
    end
  endtask
endclass
