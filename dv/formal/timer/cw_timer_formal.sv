// Timer wheel proof harness

module cw_timer_formal
  import cw_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic       [                     23:0] cycles_per_us_q8,
    input logic                                   rx_valid,
    input timer_cmd_t                             rx_data,
    input logic                                   tx_valid,
    input timer_cmd_t                             tx_data,
    input logic                                   expiry_ready,
    input logic       [$clog2(4 * ConnCount)-1:0] watch
);

  localparam int TimerCount = 4 * ConnCount;
  localparam int TimerWidth = $clog2(TimerCount);
  localparam time_us_t MaxDelayUs = time_us_t'((1 << 30) - 1);

  typedef logic [TimerWidth-1:0] timer_id_t;

  cw_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_level_if #(
      .T(time_base_t)
  ) time_base (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(timer_cmd_t)
  ) tcprx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(timer_cmd_t)
  ) tcptx_cmd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cw_msg_if #(
      .T(timer_expiry_t)
  ) expiry (
      .clk  (clk),
      .rst_n(rst_n)
  );

  always_comb begin
    cfg.cfg = '0;
    cfg.cfg.cycles_per_us_q8 = cycles_per_us_q8;
  end
  assign cfg.init_done = 1'b1;
  assign tcprx_cmd.valid = rx_valid;
  assign tcprx_cmd.data = rx_data;
  assign tcptx_cmd.valid = tx_valid;
  assign tcptx_cmd.data = tx_data;
  assign expiry.ready = expiry_ready;

  logic busy;

  cw_timer u_timer (
      .clk      (clk),
      .free_clk (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .busy     (busy),
      .time_base(time_base),
      .tcprx_cmd(tcprx_cmd),
      .tcptx_cmd(tcptx_cmd),
      .expiry   (expiry)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Hold the clock rate and the watched timer, and keep the producers to their promises
  logic      [23:0] rate_q;
  timer_id_t        watch_q;

  always_ff @(posedge clk) begin
    rate_q  <= cycles_per_us_q8;
    watch_q <= watch;
  end

  always_comb begin
    if (!first_q) begin
      assume (cycles_per_us_q8 == rate_q);
      assume (watch == watch_q);
    end
    assume (!rx_valid || !rx_data.arm || rx_data.delay_us <= MaxDelayUs);
    assume (!tx_valid || !tx_data.arm || tx_data.delay_us <= MaxDelayUs);
  end

  // Follow the last command that reached the watched timer, tcptx after tcprx in one cycle
  time_us_t now_us;
  logic     rx_hit;
  logic     tx_hit;
  logic     fired;
  logic     armed_q;
  time_us_t deadline_q;

  assign now_us = time_base.data.now_us;
  assign rx_hit = rx_valid && tcprx_cmd.ready && timer_id_t'({rx_data.conn, rx_data.kind}) == watch;
  assign tx_hit = tx_valid && tcptx_cmd.ready && timer_id_t'({tx_data.conn, tx_data.kind}) == watch;
  assign fired = expiry.valid && expiry_ready &&
      timer_id_t'({expiry.data.conn, expiry.data.kind}) == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q    <= 1'b0;
      deadline_q <= '0;
    end else if (tx_hit) begin
      armed_q    <= tx_data.arm;
      deadline_q <= now_us + tx_data.delay_us;
    end else if (rx_hit) begin
      armed_q    <= rx_data.arm;
      deadline_q <= now_us + rx_data.delay_us;
    end else if (fired) begin
      armed_q <= 1'b0;
    end
  end

  // Fire only an armed timer, once, and never before its deadline
  always_comb begin
    if (rst_n && !first_q) begin
      assert (!fired || armed_q);
      assert (!fired || seq_le(deadline_q, now_us));
    end
  end

endmodule
