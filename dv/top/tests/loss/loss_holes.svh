// Receive holes: a fifth out-of-order block, a FIN above a hole and a drop with held data

// Counts frames from the block whose IP or TCP checksum is wrong, which the initiator drops
class loss_checksum_watch extends cw_tb_net_rule;
  int unsigned bad;
  string first;

  virtual function cw_tb_net_action_e decide(cw_tb_frame frame, cw_tb_segment segment, bit parsed,
                                             int unsigned index);
    cw_tb_segment check;
    cw_tb_parse_e result;
    if (parsed) return NET_DEFAULT;
    check  = new();
    result = check.parse(frame.data);
    if (result != PARSE_BAD_TCP_CHECKSUM && result != PARSE_BAD_IP_CHECKSUM) return NET_DEFAULT;
    if (bad == 0)
      first = $sformatf(
          "%s in %0d bytes:%s",
          result.name(),
          frame.data.size(),
          cw_tb_impairment_log::describe(
              frame
          )
      );
    bad++;
    return NET_DEFAULT;
  endfunction
endclass

// Fail on any frame from the block with a bad checksum
task automatic loss_checksums_good(cw_top_env env, loss_checksum_watch watch, string phase);
  if (watch.bad != 0)
    $fatal(
        1,
        "%s: %s, %0d frames from the block with a bad checksum, first %s",
        env.name,
        phase,
        watch.bad,
        watch.first
    );
endtask

// Cut the next bytes the initiator sends into pieces of one size and drop some pieces, each as
// many times as listed
function automatic void loss_cut_pieces(cw_top_link link, cw_tb_net_seq_drop rule,
                                        int unsigned piece, int unsigned count,
                                        int unsigned dropped[$], int unsigned repeats = 1);
  bit [31:0] start = link.tcp.send_end();
  link.tcp.cuts.delete();
  for (int unsigned k = 1; k <= count; k++) link.tcp.cuts.push_back(start + 32'(k * piece));
  rule.port = link.port;
  rule.starts.delete();
  foreach (dropped[i])
  for (int unsigned r = 0; r < repeats; r++) rule.starts.push_back(start + 32'(dropped[i] * piece));
endfunction

// Wait for a ping's NOP-In
task automatic loss_wait_ping(cw_top_env env, cw_tb_iscsi_task entry, string what);
  for (int waited = 0; !entry.done; waited++) begin
    if (waited > 4000000) $fatal(1, "%s: %s not answered", env.name, what);
    @(posedge clk);
  end
endtask

// Count the down events of one connection, and whether one of a kind came
function automatic int unsigned loss_down_events(cw_top_env env, int unsigned conn,
                                                 conn_event_e kind, output bit seen);
  int unsigned count = 0;
  seen = 0;
  foreach (env.fw.events[i]) begin
    if (int'(env.fw.events[i].conn) != conn) continue;
    if (env.fw.events[i].kind == kind) seen = 1;
    if (env.fw.events[i].kind inside {EVT_PEER_RST, EVT_RETX_LIMIT, EVT_KEEPALIVE,
                                      EVT_HEADER_DIGEST, EVT_DROPPED, EVT_AXI_ERROR})
      count++;
  end
  return count;
endfunction

task automatic scenario_holes();
  cw_top_env env;
  cw_tb_iscsi_params params;
  cw_top_link fifth;
  cw_top_link closing;
  cw_top_link stopped;
  cw_tb_net_seq_drop rule;
  loss_checksum_watch checksums;
  cw_tb_iscsi_task entry;
  int unsigned counts_before[DropReasonCount];
  int unsigned counts_after[DropReasonCount];
  int unsigned holes[$];
  int unsigned middle[$] = '{1};
  int unsigned retries;
  bytes_t data;
  bit seen;

  env = new("loss_holes", rx_if, tx_if, axi_if, apb_if);
  params = new();
  apply_params(env, params);
  loss_options(env);
  env.tcp_cfg.allow_reset = 1;
  rule = new();
  rule.from_target = 0;
  env.network.i2t.rule = rule;
  checksums = new();
  env.network.t2i.rule = checksums;
  $display("loss_holes: seed %0d, digests %0d, SACK %0d", env.seed, env.policy.digests,
           env.tcp_cfg.sack);
  loss_bring_up(env, params, fifth);
  env.open_link(closing, params);
  env.open_link(stopped, params);
  env.read_check(fifth, 64'h100, 8);

  // A ping whose middle piece is lost twice, then the initiator's FIN while the last piece waits
  // above the hole. The block ignores that FIN and takes the one sent again.
  repeat (20000) @(posedge clk);
  retries = rule.dropped;
  data = cw_top_env::pattern_data(1800, 6);
  loss_cut_pieces(closing, rule, 600, 3, middle, 2);
  entry = closing.session.ping(closing.conn, data, 1);
  repeat (5000) @(posedge clk);
  if (rule.dropped == retries) $fatal(1, "loss_holes: the middle piece of the ping was not lost");
  closing.tcp.close();
  loss_wait_ping(env, entry, "ping behind the hole");
  closing.tcp.cuts.delete();
  for (int waited = 0; !closing.tcp.fin_received; waited++) begin
    if (waited > 2000000) $fatal(1, "loss_holes: the block never closed its side after the FIN");
    @(posedge clk);
  end
  if (loss_down_events(env, closing.index, EVT_PEER_FIN, seen) != 0 || !seen)
    $fatal(1, "loss_holes: connection %0d has a down event or no EVT_PEER_FIN", closing.index);
  loss_checksums_good(env, checksums, "FIN above a hole");
  $display("loss_holes: ping answered with %0d bytes, FIN above the hole taken after the repair",
           data.size());

  // A ping whose middle piece never arrives, then firmware drops the connection while the block
  // holds the last piece
  retries = rule.dropped;
  data = cw_top_env::pattern_data(1800, 7);
  loss_cut_pieces(stopped, rule, 600, 3, middle, 1000);
  entry = stopped.session.ping(stopped.conn, data, 1);
  repeat (20000) @(posedge clk);
  if (rule.dropped == retries) $fatal(1, "loss_holes: the middle piece of the ping was not lost");
  env.allowed_events[$sformatf("%0d:%s", stopped.index, "EVT_DROPPED")] = 1;
  env.pcap_options.push_back($sformatf("--allow-reset %0d", stopped.port));
  env.fw.drop_connection(stopped.index);
  for (int waited = 0; !stopped.tcp.reset_received; waited++) begin
    if (waited > 400000)
      $fatal(1, "loss_holes: no reset after the drop of connection %0d", stopped.index);
    @(posedge clk);
  end
  repeat (20000) @(posedge clk);
  if (loss_down_events(env, stopped.index, EVT_DROPPED, seen) != 1 || !seen)
    $fatal(
        1, "loss_holes: connection %0d needs exactly one down event, EVT_DROPPED", stopped.index
    );
  if (entry.done) $fatal(1, "loss_holes: the ping behind the hole was answered");
  stopped.session.pings.delete(entry.itt);
  stopped.tcp.cuts.delete();
  rule.starts.delete();
  loss_checksums_good(env, checksums, "drop with data above a hole");
  $display("loss_holes: connection %0d dropped with data above a hole, one EVT_DROPPED",
           stopped.index);

  // A WRITE whose first 7200 bytes leave in pieces of 600 with every odd piece lost once. Pieces
  // 2, 4, 6 and 8 are the four blocks the block may hold, so piece 10 is a fifth block.
  holes   = '{1, 3, 5, 7, 9};
  retries = rule.dropped;
  read_drop_counters(env, counts_before);
  loss_cut_pieces(fifth, rule, 600, 12, holes);
  data  = cw_top_env::pattern_data(16384, 5);
  entry = fifth.session.write(fifth.conn, 0, 64'h3000, data);
  for (int waited = 0;; waited++) begin
    if (waited > 400000) $fatal(1, "loss_holes: no segment counted as a fifth out-of-order block");
    repeat (1000) @(posedge clk);
    read_drop_counters(env, counts_after);
    if (counts_after[int'(DROP_OOO_LIMIT)] != counts_before[int'(DROP_OOO_LIMIT)]) break;
  end
  loss_checksums_good(env, checksums, "five holes");
  loss_complete(env, fifth, entry, 64'h3000, data.size(), 1, data);
  fifth.tcp.cuts.delete();
  read_drop_counters(env, counts_after);
  if (rule.dropped != retries + holes.size())
    $fatal(1, "loss_holes: %0d of %0d pieces dropped", rule.dropped - retries, holes.size());
  loss_checksums_good(env, checksums, "five holes");
  $display("loss_holes: WRITE done through five holes, %0d segments dropped as a fifth block",
           counts_after[int'(DROP_OOO_LIMIT)] - counts_before[int'(DROP_OOO_LIMIT)]);

  // The first connection still runs
  env.read_check(fifth, 64'h3000, 32);
  env.finish();
endtask
