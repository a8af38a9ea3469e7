// Top-level test environment

// One initiator connection with its session, as the tests use it
class cw_top_link;
  cw_tb_tcp_conn tcp;
  cw_tb_iscsi_session session;
  cw_tb_iscsi_conn conn;
  cw_top_ref_params params;
  int unsigned index;
  bit [15:0] port;
endclass

// The connections of one session, with what both sides were told to negotiate
class cw_top_session;
  int unsigned index;
  cw_top_link links[$];
  cw_tb_iscsi_params offer;
  cw_top_fw_policy target;
  cw_tb_rng rng;
  bit [63:0] lba_base;
  int unsigned issued;
  int unsigned finished;
  int unsigned failed;
  longint unsigned last_finish;

  function cw_top_link pick();
    return links[rng.range(0, links.size() - 1)];
  endfunction
endclass

class cw_top_env;
  string name;
  longint unsigned seed = 1;
  string out_dir = ".";
  string tools = "dv/tools";

  virtual cw_tb_axis_if rx_vif;
  virtual cw_tb_axis_if tx_vif;
  virtual cw_tb_axi_if axi_vif;
  virtual cw_top_apb_if apb_vif;

  cw_tb_pcap pcap;
  cw_tb_impairment_log impairments;
  cw_tb_mac_rx_driver mac_rx;
  cw_tb_mac_tx_monitor mac_tx;
  cw_tb_network network;
  cw_tb_host host;
  cw_tb_clock clock;
  cw_tb_dram dram;
  cw_top_apb apb;
  cw_top_layout layout;
  cw_top_fw_policy policy;
  cw_top_fw fw;
  cw_top_backend backend;
  cw_top_scoreboard board;
  cw_top_place_check placement;
  cw_top_window_check window;
  cw_top_digest_check digests;
  cw_top_frame_tap to_target;
  cw_top_frame_tap to_initiator;
  cw_tb_ack_watch acks;
  cw_top_conn_delay delay;
  cw_tb_tcp_config tcp_cfg;

  cw_top_link links[$];
  cw_top_session groups[$];
  string pcap_options[$];

  // jobs of the parallel workers
  local cw_top_session open_jobs[$];
  local int unsigned open_sizes[$];
  local int unsigned open_ipv6_percent;
  local int unsigned open_vlan_percent;
  local cw_top_session traffic_jobs[$];
  local int unsigned traffic_commands;
  local int unsigned traffic_depth;
  local int unsigned traffic_blocks;
  local int unsigned traffic_write_percent;
  local int unsigned workers_done;

  // Capture check off only for runs that feed malformed frames on purpose, and connection events
  // a run provokes, as "connection:kind"
  bit check_capture = 1;
  bit allowed_events[string];

  // Command window check of each session opened from now on
  bit check_cmd_window;
  cw_top_cmd_window_check cmd_windows[$];
  int unsigned connects;
  int unsigned sessions_opened;

  // frame timing for the latency figures
  longint unsigned rx_payload_end[$];
  longint unsigned tx_payload_start[$];
  bit [7:0] tx_payload_opcode[$];

  function new(string test_name, virtual cw_tb_axis_if rx_port, virtual cw_tb_axis_if tx_port,
               virtual cw_tb_axi_if axi_port, virtual cw_top_apb_if apb_port);
    name = test_name;
    rx_vif = rx_port;
    tx_vif = tx_port;
    axi_vif = axi_port;
    apb_vif = apb_port;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("out_dir=%s", out_dir));
    void'($value$plusargs("tools=%s", tools));
    if ($test$plusargs("verbose")) cw_tb_report::verbosity = 3;
    if ($test$plusargs("debug")) cw_tb_report::verbosity = 2;

    // Models
    layout = new();
    policy = new();
    tcp_cfg = new();
    tcp_cfg.rto_initial = 100000;
    pcap = new($sformatf("%s/%s.pcap", out_dir, name));
    impairments = new($sformatf("%s/%s.impairments", out_dir, name));
    mac_rx = new(rx_vif, seed * 16 + 1);
    mac_rx.pcap = pcap;
    mac_rx.log = impairments;
    mac_tx = new(tx_vif, seed * 16 + 2);
    mac_tx.pcap = pcap;
    mac_tx.log = impairments;
    // Diagnosis only: let a transmit underrun pass to see what follows it
    if ($test$plusargs("allow_tx_underrun")) mac_tx.forbid_underrun = 0;
    network = new(rx_vif, seed * 16 + 3);
    network.set_log(impairments);
    network.i2t.mtu = 9000;
    network.t2i.mtu = 9000;
    clock = new(rx_vif);
    host = new("initiator", rx_vif, 48'h02_00_00_00_00_01, 48'h02_00_00_00_00_02);
    dram = new(axi_vif, seed * 16 + 4);
    apb = new(apb_vif);
    fw = new(apb, dram, layout, policy, seed * 16 + 5);
    fw.listen_any = 0;
    backend = new(dram, apb, layout, axi_vif, seed * 16 + 6);
    placement = new(layout);
    dram.observers.push_back(placement);
    board = new();
    board.backend = backend;
    board.layout = layout;
    board.placement = placement;
    digests = new(placement, seed * 16 + 7);
    board.digests = digests;
    begin
      cw_top_backend_to_board forward = new(board, placement);
      cw_top_fw_to_board requests = new(board);
      backend.listeners.push_back(forward);
      fw.listeners.push_back(requests);
    end
    // tshark loses the PDUs that follow a reassembled PDU in the same segment, so it reports the
    // Data-In of a command it missed as an unknown exchange. The scoreboard matches every Data-In.
    pcap_options.push_back("--allow-message 'Unknown SCSI exchange'");
    window = new(host);
    to_target = new(window, 0);
    to_initiator = new(window, 1);

    // Initiator, taps, per-connection delay, network and MAC models in a loop
    delay = new();
    host.tx = to_target;
    to_target.sink = delay;
    delay.sink = network.i2t;
    network.i2t.sink = mac_rx;
    acks = new();
    mac_rx.tap = acks.inbound;
    mac_tx.sink = acks.outbound;
    acks.outbound.sink = to_initiator;
    to_initiator.sink = network.t2i;
    network.t2i.sink = host;
  endfunction

  function void set_mtu(int unsigned mtu);
    tcp_cfg.mtu = mtu;
    policy.mtu = mtu;
    network.i2t.mtu = mtu;
    network.t2i.mtu = mtu;
  endfunction

  // Record when payload frames end on receive and start on transmit
  task watch_frames();
    bytes_t rx_data;
    bytes_t tx_data;
    longint unsigned tx_beats[$];
    forever begin
      @(posedge rx_vif.clk);
      if (rx_vif.rst_n && rx_vif.tvalid && rx_vif.tready) begin
        for (int lane = 0; lane < 8; lane++)
        if (rx_vif.tkeep[lane]) rx_data.push_back(rx_vif.tdata[8*lane+:8]);
        if (rx_vif.tlast) begin
          cw_tb_segment segment = new();
          if (segment.parse(rx_data) == PARSE_OK && segment.payload.size() > 0)
            rx_payload_end.push_back(cw_tb_time::cycle);
          rx_data.delete();
        end
      end
      if (tx_vif.rst_n && tx_vif.tvalid && tx_vif.tready) begin
        tx_beats.push_back(cw_tb_time::cycle);
        for (int lane = 0; lane < 8; lane++)
        if (tx_vif.tkeep[lane]) tx_data.push_back(tx_vif.tdata[8*lane+:8]);
        if (tx_vif.tlast) begin
          cw_tb_segment segment = new();
          if (segment.parse(tx_data) == PARSE_OK && segment.payload.size() > 0) begin
            int unsigned first = segment.tcp_offset + segment.tcp_header_length;
            tx_payload_start.push_back(tx_beats[first/8]);
            tx_payload_opcode.push_back(segment.payload[0]);
          end
          tx_data.delete();
          tx_beats.delete();
        end
      end
      if (!rx_vif.rst_n) rx_data.delete();
      if (!tx_vif.rst_n) begin
        tx_data.delete();
        tx_beats.delete();
      end
    end
  endtask

  task start();
    apb.idle();
    fork
      mac_rx.run();
      mac_tx.run();
      network.run();
      delay.run(rx_vif);
      host.run();
      dram.run();
      backend.watch();
      backend.run();
      fw.run();
      watch_frames();
    join_none
  endtask

  //--------------------------------------------------------------------------------------------
  // Connections

  // Open a TCP connection, let firmware take it over, log in and wait for the parameters. With a
  // leader the connection joins the leader's session, otherwise it leads a new one.
  task open_link(output cw_top_link link, input cw_tb_iscsi_params params, input bit ipv6 = 0,
                 input bit vlan = 0, input bit [15:0] vlan_tci = 16'h0064,
                 input bit [47:0] isid = 48'h80_1234_5678_00, input cw_top_link leader = null,
                 input bit [15:0] port = 0, input cw_tb_tcp_config settings = null,
                 input cw_top_fw_policy target = null);
    link = new();
    start_link(link, params, ipv6, vlan, vlan_tci, isid, leader, port, settings, target);
    finish_link(link, leader);
  endtask

  // First half of open_link: the SYN, the session binding and, unless wait_handover is 0, the
  // wait for the handover
  task start_link(cw_top_link link, cw_tb_iscsi_params params, bit ipv6 = 0, bit vlan = 0,
                  bit [15:0] vlan_tci = 16'h0064, bit [47:0] isid = 48'h80_1234_5678_00,
                  cw_top_link leader = null, bit [15:0] port = 0,
                  cw_tb_tcp_config settings = null, cw_top_fw_policy target = null,
                  bit wait_handover = 1);
    cw_tb_iscsi_params offer = params.copy();
    if (settings == null) settings = tcp_cfg;
    link.port = port != 0 ? port : 16'(40001 + connects);
    connects++;
    fw.listen_port[link.port] = 1;
    if (leader != null) fw.session_of_port[link.port] = leader.params.session;
    else begin
      fw.session_of_port[link.port] = sessions_opened;
      sessions_opened++;
    end
    if (leader == null && target != null) fw.session_policy[fw.session_of_port[link.port]] = target;
    if (ipv6)
      link.tcp = host.connect(
          settings,
          1,
          {
            64'h2001_0db8_0000_0000, 64'(16'h10 + link.port)
          },
          {
            64'h2001_0db8_0000_0000, 64'h1
          },
          link.port,
          3260,
          vlan,
          vlan_tci
      );
    else
      link.tcp = host.connect(
          settings,
          0,
          128'hc000_020a + 128'(connects),
          128'hc000_0201,
          link.port,
          3260,
          vlan,
          vlan_tci
      );
    if (leader == null) begin
      link.session = new($sformatf("s%0d", link.port), offer, clock, isid + 48'(connects));
      link.session.observers.push_back(board);
      link.session.observers.push_back(digests);
      if (check_cmd_window) begin
        cw_top_fw_policy session_policy = fw.policy_of(fw.session_of_port[link.port]);
        cw_top_cmd_window_check check = new(
            $sformatf("window_s%0d", fw.session_of_port[link.port]),
            session_policy.quota != 0 ? session_policy.quota : fw.quota_default);
        link.session.observers.push_back(check);
        cmd_windows.push_back(check);
      end
      board.sessions.push_back(link.session);
      host.add_app(link.session);
    end else link.session = leader.session;
    link.conn = link.session.add_connection(link.tcp, 16'(link.session.conns.size()));
    digests.tcps[link.conn.name] = link.tcp;
    link.params = new();
    link.params.session = fw.session_of_port[link.port];
    board.add_conn(link.conn.name, link.params);
    host.add_app(link.conn);

    cw_tb_report::info(name, $sformatf(
                       "opening connection %0d from port %0d (IPv%0d, VLAN %0d, session %0d)",
                       link.index,
                       link.port,
                       ipv6 ? 6 : 4,
                       vlan,
                       link.params.session
                       ));
    if (wait_handover) fw.wait_port_handed_over(link.port, link.index);
  endtask

  // Second half of open_link: the login and the values the model predicts from
  task finish_link(cw_top_link link, cw_top_link leader = null);
    cw_top_fw_conn fw_conn;
    cw_top_fw_policy target;
    if (leader != null)
      for (int waited = 0; link.session.tsih == 0; waited++) begin
        if (waited > 4000000) cw_tb_report::fail(name, "leading login did not finish");
        clock.step();
      end
    link.conn.login(clock);
    fw.wait_ready(link.index);

    // Values the model predicts from, as firmware wrote them
    fw_conn = fw.conns[link.index];
    target = fw.policy_of(fw_conn.session);
    link.params.datain_segment_len = fw_conn.datain_segment_len;
    link.params.max_burst_length = fw_conn.max_burst_length;
    link.params.first_burst_length = fw_conn.first_burst_length;
    link.params.target_mrdsl = target.max_recv_data_segment_length;
    link.params.initial_r2t = fw_conn.initial_r2t;
    link.params.immediate_data = fw_conn.immediate_data;
    link.params.max_outstanding_r2t = fw_conn.max_outstanding_r2t;
    link.params.error_recovery_level = fw_conn.error_recovery_level;
    link.params.data_pdu_in_order = fw_conn.data_pdu_in_order;
    link.params.data_sequence_in_order = fw_conn.data_sequence_in_order;
    link.params.quota = target.quota != 0 ? target.quota : fw.quota_default;
    link.params.session = fw_conn.session;
    if (link.conn.header_digest != fw_conn.header_digest || link.conn.data_digest != fw_conn.data_digest)
      cw_tb_report::fail(name, "initiator and firmware disagree on digests");
    links.push_back(link);
  endtask

  // Forget every connection, as a block reset does
  function void drop_links();
    foreach (links[i]) board.forget_conn(links[i].conn.name);
    board.forget_sessions();
    links.delete();
    groups.delete();
    sessions_opened = 0;
    host.conns.delete();
    host.apps.delete();
    window.forget();
    acks.forget();
    placement.reset();
  endfunction

  //--------------------------------------------------------------------------------------------
  // Sessions of several connections

  // Initiator address of a connection, as start_link gives it
  function bit [127:0] initiator_ip(bit ipv6, bit [15:0] port, int unsigned connect_number);
    return ipv6 ? {64'h2001_0db8_0000_0000, 64'(16'h10 + port)} : 128'hc000_020a + 128'(connect_number);
  endfunction

  function bit [127:0] target_ip(bit ipv6);
    return ipv6 ? {64'h2001_0db8_0000_0000, 64'h1} : 128'hc000_0201;
  endfunction

  // Key hashes of the connection table: CRC-16 (seed 0xffff, MSB first) over remote address,
  // local address, remote port and local port, IPv4 addresses zero-extended. The first table
  // takes polynomial 0x1021 and the second 0x8005.
  static function bit [15:0] table_hash(bit ipv6, bit [127:0] remote_ip, bit [127:0] local_ip,
                                        bit [15:0] remote_port, bit [15:0] local_port,
                                        bit [15:0] polynomial = 16'h1021);
    bit [287:0] key;
    bit [15:0] crc = 16'hffff;
    key = {
      ipv6 ? remote_ip : {96'h0, remote_ip[31:0]},
      ipv6 ? local_ip : {96'h0, local_ip[31:0]},
      remote_port,
      local_port
    };
    for (int bit_index = 287; bit_index >= 0; bit_index--) begin
      bit feedback = crc[15] ^ key[bit_index];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ polynomial;
    end
    return crc;
  endfunction

  // Draw one session's negotiation on both sides
  function void draw_negotiation(cw_tb_rng rng, cw_tb_iscsi_params offer, cw_top_fw_policy target);
    string digest_offers[3] = '{"CRC32C,None", "None", "CRC32C"};
    int unsigned burst_choices[4] = '{16384, 32768, 65536, 262144};
    int unsigned first_choices[3] = '{8192, 16384, 65536};
    int unsigned segment_choices[3] = '{4096, 8192, 16384};
    int unsigned mtu_choices[4] = '{1500, 4000, 8000, 9000};
    offer.header_digest = digest_offers[rng.range(0, 2)];
    offer.data_digest = digest_offers[rng.range(0, 2)];
    offer.error_recovery_level = rng.range(0, 2);
    offer.max_burst_length = burst_choices[rng.range(0, 3)];
    offer.first_burst_length = first_choices[rng.range(0, 2)];
    offer.initial_r2t = rng.range(0, 1) == 1;
    offer.immediate_data = rng.range(0, 1) == 1;
    offer.max_outstanding_r2t = rng.range(1, 4);
    offer.max_recv_data_segment_length = segment_choices[rng.range(0, 2)];
    offer.data_pdu_in_order = rng.range(0, 1) == 1;
    offer.data_sequence_in_order = rng.range(0, 1) == 1;
    target.digests = rng.range(0, 1) == 1;
    target.max_recv_data_segment_length = segment_choices[rng.range(0, 2)];
    target.data_pdu_in_order = rng.range(0, 1) == 1;
    target.data_sequence_in_order = rng.range(0, 1) == 1;
    target.mtu = mtu_choices[rng.range(0, 3)];
  endfunction

  // Open one session of count connections, leader first, with IP version and VLAN drawn per
  // connection
  task open_session(cw_top_session group, int unsigned count, int unsigned ipv6_percent,
                    int unsigned vlan_percent);
    cw_top_link link;
    cw_top_link leader;
    bit ipv6;
    bit vlan;
    bit [15:0] tci;
    for (int unsigned k = 0; k < count; k++) begin
      link = new();
      ipv6 = group.rng.range(1, 100) <= ipv6_percent;
      vlan = group.rng.range(1, 100) <= vlan_percent;
      tci = 16'(group.rng.range(1, 4094));
      // Pass the leader through a variable, because a conditional handle argument of a
      // waiting task drops a reference each call
      if (k == 0) leader = null;
      else leader = group.links[0];
      start_link(link, group.offer, ipv6, vlan, tci, 48'h80_1234_5678_00,
                 leader, 0, null, group.target);
      finish_link(link, leader);
      group.links.push_back(link);
    end
    group.index = group.links[0].params.session;
  endtask

  // Open sessions of the given sizes, at most parallel of them at a time
  task open_sessions(int unsigned sizes[$], bit draw, int unsigned ipv6_percent,
                     int unsigned vlan_percent, int unsigned parallel = 4,
                     cw_tb_iscsi_params offer = null);
    int unsigned first = groups.size();
    cw_top_session group;
    foreach (sizes[s]) begin
      group = new();
      group.rng = new(seed * 977 + 64'(first + s) * 131 + 17);
      if (offer != null) group.offer = offer.copy();
      else group.offer = new();
      group.target = policy.copy();
      if (draw) draw_negotiation(group.rng, group.offer, group.target);
      group.lba_base = 64'(first + s) << 20;
      groups.push_back(group);
      open_jobs.push_back(group);
      open_sizes.push_back(sizes[s]);
    end
    open_ipv6_percent = ipv6_percent;
    open_vlan_percent = vlan_percent;
    workers_done = 0;
    for (int unsigned worker = 0; worker < parallel; worker++) begin
      fork
        open_worker();
      join_none
    end
    while (workers_done < parallel) @(posedge rx_vif.clk);
    cw_tb_report::info(name, $sformatf("%0d sessions with %0d connections open", groups.size(),
                                       links.size()));
  endtask

  // Workers take their jobs from queues, so no forked block needs its own copy of a loop variable
  local task open_worker();
    cw_top_session group;
    int unsigned count;
    while (open_jobs.size() > 0) begin
      group = open_jobs.pop_front();
      count = open_sizes.pop_front();
      open_session(group, count, open_ipv6_percent, open_vlan_percent);
    end
    workers_done++;
  endtask

  // Give each initiator connection its own delay towards the block
  function void spread_delays(cw_tb_rng rng, int unsigned most);
    foreach (links[i]) delay.delay_of_port[links[i].port] = rng.range(0, most);
  endfunction

  // Random READs and WRITEs of one session over its connections, at most depth open at a time
  task session_traffic(cw_top_session group, int unsigned commands, int unsigned depth,
                       int unsigned most_blocks, int unsigned write_percent);
    cw_tb_iscsi_task open[$];
    cw_top_link link;
    int unsigned blocks;
    bit [63:0] lba;
    bytes_t data;
    for (int unsigned k = 0; k < commands; k++) begin
      link = group.pick();
      blocks = group.rng.range(1, most_blocks);
      lba = group.lba_base + 64'(group.issued) * 64'(most_blocks);
      while (open.size() >= depth) begin
        reap(group, open);
        @(posedge rx_vif.clk);
      end
      if (group.rng.range(1, 100) <= write_percent) begin
        data = pattern_data(blocks << layout.lun_block_shift, group.index * 4096 + group.issued);
        open.push_back(link.session.write(link.conn, 0, lba, data));
      end else open.push_back(link.session.read(link.conn, 0, lba, blocks));
      group.issued++;
    end
    while (open.size() > 0) begin
      reap(group, open);
      @(posedge rx_vif.clk);
    end
  endtask

  local function void reap(cw_top_session group, ref cw_tb_iscsi_task open[$]);
    for (int i = 0; i < open.size();) begin
      if (open[i].done) begin
        if (open[i].status != 0) begin
          group.failed++;
          cw_tb_report::fail(name, $sformatf("session %0d: ITT 0x%08x ended with status 0x%02x",
                                             group.index, open[i].itt, open[i].status));
        end
        group.finished++;
        group.last_finish = cw_tb_time::cycle;
        open.delete(i);
      end else i++;
    end
  endfunction

  // Run session_traffic on every session at once and wait for all
  task all_traffic(int unsigned commands, int unsigned depth, int unsigned most_blocks,
                   int unsigned write_percent);
    foreach (groups[g]) traffic_jobs.push_back(groups[g]);
    traffic_commands = commands;
    traffic_depth = depth;
    traffic_blocks = most_blocks;
    traffic_write_percent = write_percent;
    workers_done = 0;
    foreach (groups[g]) begin
      fork
        traffic_worker();
      join_none
    end
    while (workers_done < groups.size()) @(posedge rx_vif.clk);
  endtask

  local task traffic_worker();
    cw_top_session group = traffic_jobs.pop_front();
    session_traffic(group, traffic_commands, traffic_depth, traffic_blocks, traffic_write_percent);
    workers_done++;
  endtask

  //--------------------------------------------------------------------------------------------
  // Traffic helpers

  static function bytes_t pattern_data(int unsigned length, int unsigned salt);
    bytes_t data;
    for (int unsigned i = 0; i < length; i++) data.push_back(8'(i * 31 + salt * 7 + (i >> 9)));
    return data;
  endfunction

  // READ a range and compare with the flash model
  task read_check(cw_top_link link, bit [63:0] lba, int unsigned blocks, bit long_form = 0);
    cw_tb_iscsi_task entry = link.session.read(link.conn, 0, lba, blocks, long_form);
    bytes_t expected;
    link.session.wait_done(entry);
    if (entry.status != 0) cw_tb_report::fail(name, $sformatf("READ status 0x%02x", entry.status));
    expected = backend.read_flash(layout.lun_namespace, lba, blocks << layout.lun_block_shift);
    if (entry.read_data != expected)
      cw_tb_report::fail(name, $sformatf(
                         "READ of LBA %0d returned other data than the flash holds", lba));
    cw_tb_report::info(name, $sformatf("READ of %0d bytes at LBA %0d checked", expected.size(), lba
                       ));
  endtask

  task write_check(cw_top_link link, bit [63:0] lba, const ref bytes_t data,
                   input bit long_form = 0);
    cw_tb_iscsi_task entry = link.session.write(link.conn, 0, lba, data, long_form);
    bytes_t stored;
    link.session.wait_done(entry);
    if (entry.status != 0) cw_tb_report::fail(name, $sformatf("WRITE status 0x%02x", entry.status));
    stored = backend.read_flash(layout.lun_namespace, lba, data.size());
    if (stored != data)
      cw_tb_report::fail(name, $sformatf("WRITE of LBA %0d left other data in flash", lba));
    cw_tb_report::info(
        name, $sformatf(
        "WRITE of %0d bytes at LBA %0d checked (%0d R2Ts)", data.size(), lba, entry.r2t_count));
  endtask

  //--------------------------------------------------------------------------------------------
  // Statistics

  // Read every statistics counter once traffic has ended and compare it with the count the models
  // kept: no impairment means no drop and no AXI error, frames are counted at the MAC ports, PDUs
  // by the initiator, retransmissions by the window checker and digest errors where injected
  task check_statistics(int unsigned quiet = 30000);
    bit [31:0] value;
    bit [31:0] expected[bit [15:0]];
    string label[bit [15:0]];
    string problems[$];
    int unsigned rx_pdus = 0;
    int unsigned tx_pdus = 0;
    if (network.i2t.corrupted + network.i2t.dropped + network.i2t.duplicated + network.i2t.reordered != 0)
      cw_tb_report::fail(name, "the statistics check needs a run without impairments");
    foreach (links[i]) links[i].session.wait_idle();
    repeat (quiet) @(posedge rx_vif.clk);
    foreach (links[i]) begin
      rx_pdus += links[i].conn.pdus_sent;
      tx_pdus += links[i].conn.pdus_received;
    end
    for (int reason = 0; reason < DropReasonCount; reason++) begin
      drop_reason_e kind = drop_reason_e'(reason);
      expected[RegStatBase+16'(4*reason)] = 0;
      label[RegStatBase+16'(4*reason)] = kind.name();
    end
    expected[RegStatBase+16'h30] = 0;
    label[RegStatBase+16'h30] = "AXI error responses";
    expected[RegStatRxFrames] = mac_rx.frames_sent;
    label[RegStatRxFrames] = "received frames";
    expected[RegStatTxFrames] = mac_tx.frames_received;
    label[RegStatTxFrames] = "sent frames";
    expected[RegStatRxPdus] = rx_pdus;
    label[RegStatRxPdus] = "received PDUs";
    expected[RegStatTxPdus] = tx_pdus;
    label[RegStatTxPdus] = "sent PDUs";
    expected[RegStatRetransmits] = window.retransmissions;
    label[RegStatRetransmits] = "retransmissions";
    expected[RegStatDigestErrors] = digests.injected;
    label[RegStatDigestErrors] = "digest errors";
    foreach (expected[address]) begin
      apb.read(address, value);
      $display("%s: statistics 0x%03x %-20s %0d, model %0d", name, address, label[address], value,
               expected[address]);
      if (value != expected[address])
        problems.push_back($sformatf("%s reads %0d, model counts %0d", label[address], value,
                                     expected[address]));
    end
    if (problems.size() > 0)
      cw_tb_report::fail(name, $sformatf("%0d statistics counters differ from the model, first: %s",
                                         problems.size(), problems[0]));
  endtask

  //--------------------------------------------------------------------------------------------
  // End of test

  task finish(bit allow_unexpected = 0);
    string command;
    int status;
    foreach (links[i]) links[i].session.wait_idle();
    if (acks.failures.size() > 0)
      cw_tb_report::fail(name, $sformatf("%0d ACK failures, the first: %s", acks.failures.size(),
                                         acks.failures[0]));
    board.final_check();
    if (fw.unexpected != 0 && !allow_unexpected)
      cw_tb_report::fail(name, {"firmware saw what it did not expect: ", fw.unexpected_log[0]});
    foreach (fw.events[i])
      if (fw.events[i].kind != EVT_PEER_FIN && fw.events[i].kind != EVT_CLOSED &&
          !allowed_events.exists(
              $sformatf("%0d:%s", fw.events[i].conn, fw.events[i].kind.name())
          ))
        cw_tb_report::fail(
            name, $sformatf(
            "connection event %s on connection %0d", fw.events[i].kind.name(), fw.events[i].conn));
    repeat (2000) @(posedge rx_vif.clk);
    if (check_cmd_window) begin
      int unsigned requests = 0;
      int unsigned logins = 0;
      foreach (cmd_windows[i]) begin
        requests += cmd_windows[i].requests_checked;
        logins += cmd_windows[i].logins_checked;
      end
      $display("%s: %0d requests and %0d Login Responses checked against the command window of %0d sessions",
               name, requests, logins, cmd_windows.size());
      if (requests == 0 || logins == 0)
        cw_tb_report::fail(name, "the command window check saw no request or no Login Response");
    end
    $display("%s: %0d PDUs checked, %0d data bytes compared, %0d backend commands matched", name,
             board.pdus_checked, board.data_bytes_checked, board.commands_matched);
    $display("%s: %0d bytes placed in %0d buffers, %0d segments window-checked, %0d NOP-In", name,
             placement.bytes_placed, placement.buffers_checked, window.segments_checked,
             board.nop_ins);
    $display("%s: %0d ACKs checked, %0d repeated, %0d segments allowed a repeat, %0d TSecr checked",
             name, acks.acks_checked, acks.repeats, acks.prompts, acks.echoes_checked);
    $display(
        "%s: MAC %0d frames in, %0d out; DRAM %0d read and %0d write bursts, peak %0d outstanding",
        name, mac_rx.frames_sent, mac_tx.frames_received, dram.read_bursts, dram.write_bursts,
        dram.peak_outstanding);
    pcap.close();
    impairments.close();
    if (!check_capture) begin
      $display("%s: capture check not run, the run feeds malformed frames on purpose", name);
      $display("TEST PASSED");
      $finish;
      return;
    end

    // Decode both directions with tshark
    command = $sformatf("python3 %s/check_pcap.py --log %s/%s.impairments", tools, out_dir, name);
    foreach (pcap_options[i]) command = {command, " ", pcap_options[i]};
    command = {command, $sformatf(" %s/%s.pcap", out_dir, name)};
    $display("running %s", command);
    status = $system(command);
    if (status != 0)
      cw_tb_report::fail(name, $sformatf("check_pcap.py failed with status %0d", status));
    $display("TEST PASSED");
    $finish;
  endtask
endclass
