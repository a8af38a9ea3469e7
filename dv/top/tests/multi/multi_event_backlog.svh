// Events backed up while firmware pops nothing

typedef enum int {
  BACKLOG_RESET,
  BACKLOG_SILENT,
  BACKLOG_DROP
} backlog_end_e;

// Loses every frame that a silenced initiator port sends
class backlog_silence extends cw_tb_net_rule;
  bit silent[bit [15:0]];

  virtual function cw_tb_net_action_e decide(cw_tb_frame frame, cw_tb_segment segment, bit parsed,
                                             int unsigned index);
    if (parsed && silent.exists(segment.src_port)) return NET_DROP;
    return NET_DEFAULT;
  endfunction
endclass

// Send a RST at the initiator's next sequence number, which lies past its FIN, and forget the
// connection on the initiator side
function automatic void backlog_reset(cw_top_env env, cw_tb_tcp_conn tcp);
  cw_tb_segment segment = new();
  cw_tb_frame frame = new();
  segment.dst_mac = tcp.remote_mac;
  segment.src_mac = tcp.local_mac;
  segment.has_vlan = tcp.has_vlan;
  segment.vlan_tci = tcp.vlan_tci;
  segment.ipv6 = tcp.ipv6;
  segment.src_ip = tcp.local_ip;
  segment.dst_ip = tcp.remote_ip;
  segment.src_port = tcp.local_port;
  segment.dst_port = tcp.remote_port;
  segment.seq = tcp.snd_nxt;
  segment.flags = TCP_RST;
  frame.data = segment.build();
  env.host.forget(tcp);
  env.network.i2t.put(frame);
endfunction

// Every connection carries traffic and is then ended by its initiator with a FIN, followed by a
// RST of the initiator, a retransmission limit behind a silenced initiator, or a drop by
// firmware. Firmware pops no event until every down event is due, then pops them all, checks
// each against what the connection's ending must give, and opens every index again for new
// sessions that carry traffic.
task automatic scenario_event_backlog();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_tb_rng rng;
  backlog_silence silence;
  int unsigned sizes[$];
  cw_top_link closing[$];
  backlog_end_e ending[$];
  int unsigned order[$];
  conn_event_e expected[int unsigned][$];
  int unsigned reopened[$];
  bit was_open[int unsigned];
  int unsigned counts[3];
  int unsigned sessions = SessCount;
  int unsigned connections = ConnCount;
  int unsigned commands = 4;
  int unsigned depth = 4;
  int unsigned retx_limit = 2;
  int unsigned spacing = 400;
  int unsigned remaining = 0;
  int unsigned popped = 0;
  int unsigned acked;
  int unsigned reset;
  int unsigned waiting;
  longint unsigned closed_at;
  longint unsigned held_for;
  bit [31:0] status;

  void'($value$plusargs("sessions=%d", sessions));
  void'($value$plusargs("connections=%d", connections));
  void'($value$plusargs("commands=%d", commands));
  void'($value$plusargs("depth=%d", depth));
  void'($value$plusargs("retx_limit=%d", retx_limit));
  void'($value$plusargs("spacing=%d", spacing));
  env = new("multi_event_backlog", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  env.tcp_cfg.allow_reset = 1;
  env.tcp_cfg.rto_min = 1000000;
  env.board.allow_nop_in = 1;

  // Short retransmission limit, so a silenced initiator is given up within a few milliseconds
  env.fw.rto_max_us = 2000;
  env.fw.extra_addresses.push_back(RegRetxLimit);
  env.fw.extra_values.push_back(retx_limit);
  silence = new();
  env.network.i2t.rule = silence;
  rng = new(env.seed + 3000);
  for (int unsigned s = 0; s < sessions; s++)
    sizes.push_back(connections / sessions + (s < connections % sessions ? 1 : 0));
  $display("multi_event_backlog: seed %0d, %0d connections in %0d sessions, ERL %0d, retransmission limit %0d",
           env.seed, connections, sessions, params.error_recovery_level, retx_limit);

  env.start();
  dump_at(env);
  reset_block(16, 1);
  env.fw.init();
  env.open_sessions(sizes, 0, 50, 50, 4, params);
  env.all_traffic(commands, depth, 32, 50);
  $display("multi_event_backlog: traffic of %0d connections done at cycle %0d", env.links.size(),
           cw_tb_time::cycle);

  // Stop popping events and close every connection from the initiator
  env.fw.hold_events = 1;
  foreach (env.links[i]) begin
    closing.push_back(env.links[i]);
    ending.push_back(backlog_end_e'(rng.range(0, 2)));
    order.push_back(i);
    expected[env.links[i].index].push_back(EVT_PEER_FIN);
    was_open[env.links[i].index] = 1;
    env.links[i].tcp.close();
  end
  closed_at = cw_tb_time::cycle;
  for (int waited = 0;; waited++) begin
    acked = 0;
    foreach (closing[i]) if (closing[i].tcp.fin_acked) acked++;
    if (acked == closing.size()) break;
    if (waited > 1000000) begin
      env.apb.read(RegEvqStatus, status);
      $fatal(1, "multi_event_backlog: %0d of %0d initiator FINs acknowledged within 1000000 cycles, RegEvqStatus 0x%08x",
             acked, closing.size(), status);
    end
    @(posedge clk);
  end
  $display("multi_event_backlog: every FIN acknowledged %0d cycles after the first",
           cw_tb_time::cycle - closed_at);

  // End each connection in a random order
  for (int k = order.size() - 1; k > 0; k--) begin
    int unsigned other = rng.range(0, k);
    int unsigned kept = order[k];
    order[k] = order[other];
    order[other] = kept;
  end
  foreach (order[k]) begin
    cw_top_link link = closing[order[k]];
    backlog_end_e kind = ending[order[k]];
    counts[kind]++;
    case (kind)
      BACKLOG_RESET: begin
        env.pcap_options.push_back($sformatf("--allow-peer-reset %0d", link.port));
        backlog_reset(env, link.tcp);
        expected[link.index].push_back(EVT_PEER_RST);
      end
      BACKLOG_SILENT: begin
        cw_tb_iscsi_pdu pdu = new(ISCSI_NOP_IN);
        env.pcap_options.push_back($sformatf("--allow-reset %0d", link.port));
        silence.silent[link.port] = 1;
        pdu.set_final(1);
        pdu.set_lun(0);
        pdu.set_word(16, ISCSI_RESERVED_TAG);
        pdu.set_word(20, ISCSI_RESERVED_TAG);
        env.fw.send_pdu(link.index, pdu, 1, 0, 1);
        expected[link.index].push_back(EVT_RETX_LIMIT);
      end
      BACKLOG_DROP: begin
        env.pcap_options.push_back($sformatf("--allow-reset %0d", link.port));
        env.fw.erl_command(3'(RECOVER_CONN_DOWN), link.index);
        expected[link.index].push_back(EVT_DROPPED);
      end
      default: ;
    endcase
    remaining += 2;
    repeat (rng.range(0, spacing)) @(posedge clk);
  end
  $display("multi_event_backlog: %0d reset by the initiator, %0d silenced, %0d dropped",
           counts[BACKLOG_RESET], counts[BACKLOG_SILENT], counts[BACKLOG_DROP]);

  // Wait for the RST of every silenced or dropped connection
  for (int waited = 0;; waited++) begin
    reset = 0;
    waiting = 0;
    foreach (closing[i]) begin
      if (ending[i] == BACKLOG_RESET) continue;
      waiting++;
      if (closing[i].tcp.reset_received) reset++;
    end
    if (reset == waiting) break;
    if (waited > 6000000) begin
      env.apb.read(RegEvqStatus, status);
      $fatal(1, "multi_event_backlog: %0d of %0d silenced or dropped connections reset within 6000000 cycles, RegEvqStatus 0x%08x",
             reset, waiting, status);
    end
    @(posedge clk);
  end
  repeat (20000) @(posedge clk);
  held_for = cw_tb_time::cycle - closed_at;
  env.apb.read(RegEvqStatus, status);
  $display("multi_event_backlog: %0d events due after %0d cycles without a pop, RegEvqStatus 0x%08x",
           remaining, held_for, status);

  // Pop every event and check it against its connection's ending
  while (remaining > 0) begin
    conn_event_t head;
    int unsigned count;
    int unsigned conn;
    for (int waited = 0; ; waited++) begin
      env.apb.read(RegEvqStatus, status);
      if (status[31]) break;
      if (waited > 2000)
        $fatal(1, "multi_event_backlog: RegEvqStatus 0x%08x shows no event after %0d pops, %0d still expected",
               status, popped, remaining);
    end
    count = 32'(status[20:16]);
    if (remaining < 32 && (count == 0 || count > remaining))
      $fatal(1, "multi_event_backlog: RegEvqStatus 0x%08x counts %0d events with %0d still expected",
             status, count, remaining);
    head = cw_top_regs::event_head(status);
    conn = 32'(head.conn);
    if (!expected.exists(conn) || expected[conn].size() == 0)
      $fatal(1, "multi_event_backlog: event %s of connection %0d after pop %0d was not expected",
             head.kind.name(), conn, popped);
    if (head.kind != expected[conn][0])
      $fatal(1, "multi_event_backlog: event %s of connection %0d after pop %0d, expected %s",
             head.kind.name(), conn, popped, expected[conn][0].name());
    void'(expected[conn].pop_front());
    env.apb.write(RegEvqPop, 32'h1);
    popped++;
    remaining--;
    env.fw.conns[conn].events.push_back(head.kind);

    // Serve it as firmware does
    if (head.kind == EVT_PEER_FIN) env.fw.conn_command(CONN_FIN, conn);
    else begin
      conn_table_status_e result;
      env.fw.conns[conn].down = 1;
      env.fw.conn_command(CONN_CLOSE, conn);
      env.fw.table_command(CTAB_DELETE, conn, result);
      if (result != CTAB_OK)
        $fatal(1, "multi_event_backlog: table delete of connection %0d answered %s", conn,
               result.name());
      reopened.push_back(conn);
    end
  end
  repeat (20000) @(posedge clk);
  env.apb.read(RegEvqStatus, status);
  if (status[31])
    $fatal(1, "multi_event_backlog: event %s of connection %0d beyond the %0d expected",
           cw_top_regs::event_head(status).kind.name(), cw_top_regs::event_head(status).conn, popped);
  $display("multi_event_backlog: %0d events popped in order, none lost and none beyond them",
           popped);

  // Open every index again for new sessions under the old session indices
  for (int unsigned s = 0; s < sessions; s++) begin
    env.fw.ctx_write(TABLE_SESS_CFG, s, '0, SessCfgWidth);
    env.fw.sessions.delete(s);
  end
  env.drop_links();
  env.fw.hold_events = 0;
  foreach (reopened[i]) env.fw.reuse_indices.push_back(reopened[i]);
  env.open_sessions(sizes, 0, 50, 50, 4, params);
  foreach (env.links[i])
    if (!was_open.exists(env.links[i].index))
      $fatal(1, "multi_event_backlog: a new login took connection %0d, which was never closed",
             env.links[i].index);
  $display("multi_event_backlog: %0d connections logged in again at cycle %0d", env.links.size(),
           cw_tb_time::cycle);
  env.all_traffic(commands, depth, 32, 50);
  env.finish();
endtask
