// Timer checker

module cw_timer_checker
  import cw_pkg::*;
#(
    parameter int unsigned TimerCount = 4 * ConnCount,
    parameter int unsigned TimerWidth = $clog2(TimerCount)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           busy,
    input logic                           rx_valid,
    input logic                           rx_ready,
    input logic                           rx_arm,
    input time_us_t                       rx_delay,
    input logic          [TimerWidth-1:0] rx_timer,
    input logic                           tx_valid,
    input logic                           tx_ready,
    input logic                           tx_arm,
    input time_us_t                       tx_delay,
    input logic          [TimerWidth-1:0] tx_timer,
    input logic                           expiry_valid,
    input logic                           expiry_ready,
    input timer_expiry_t                  expiry_data,
    input logic          [TimerCount-1:0] armed,
    input logic          [TimerCount-1:0] pending,
    input logic                           event_valid,
    input time_us_t                       event_time,
    input time_us_t                       cursor,
    input time_us_t                       now_us,
    input logic                           idle
);

  localparam time_us_t DelayLimitUs = time_us_t'(1 << 30);
  localparam time_us_t MaxDelayUs = DelayLimitUs - 1;

  // Follow the last command of each timer, tcptx after tcprx in one cycle
  logic     [TimerCount-1:0] expect_armed_q;
  time_us_t                  expect_deadline_q[TimerCount];
  logic                      rx_take;
  logic                      tx_take;
  logic                      fired;
  logic     [TimerWidth-1:0] fired_timer;

  assign rx_take = rx_valid && rx_ready;
  assign tx_take = tx_valid && tx_ready;
  assign fired = expiry_valid && expiry_ready;
  assign fired_timer = {expiry_data.conn, expiry_data.kind};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_armed_q <= '0;
    end else begin
      if (fired) begin
        expect_armed_q[fired_timer] <= 1'b0;
      end
      if (rx_take) begin
        expect_armed_q[rx_timer] <= rx_arm;
        expect_deadline_q[rx_timer] <= now_us + (rx_delay > MaxDelayUs ? MaxDelayUs : rx_delay);
      end
      if (tx_take) begin
        expect_armed_q[tx_timer] <= tx_arm;
        expect_deadline_q[tx_timer] <= now_us + (tx_delay > MaxDelayUs ? MaxDelayUs : tx_delay);
      end
    end
  end

  // Check that only an armed timer fires, once per arm, and never before its deadline
  assert property (@(posedge clk) disable iff (!rst_n) fired |-> expect_armed_q[fired_timer])
  else $error("cw_timer: timer %0d fired while not armed", fired_timer);

  assert property (@(posedge clk) disable iff (!rst_n) fired |-> seq_le(
      expect_deadline_q[fired_timer], now_us
  ))
  else
    $error(
        "cw_timer: timer %0d fired at %0d before its deadline %0d",
        fired_timer,
        now_us,
        expect_deadline_q[fired_timer]
    );

  // Check the expiry handshake
  assert property (@(posedge clk) disable iff (!rst_n) expiry_valid && !expiry_ready |=>
      expiry_valid && $stable(
      expiry_data
  ))
  else $error("cw_timer: expiry changed before its transfer");

  // Check that commands wait while an expiry is offered
  assert property (@(posedge clk) disable iff (!rst_n) expiry_valid |-> !rx_ready && !tx_ready)
  else $error("cw_timer: command accepted while an expiry is offered");

  // Check the delay range that producers promise
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_ready && rx_arm |->
      rx_delay < DelayLimitUs)
  else $error("cw_timer: tcprx delay %0d out of range", rx_delay);

  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_ready && tx_arm |->
      tx_delay < DelayLimitUs)
  else $error("cw_timer: tcptx delay %0d out of range", tx_delay);

  // Check that no port accepts during reset
  assert property (@(posedge clk) !rst_n |-> !rx_ready && !tx_ready && !expiry_valid)
  else $error("cw_timer: transfer during reset");

  // Check that a timer is never both armed and waiting to fire
  assert property (@(posedge clk) disable iff (!rst_n) (armed & pending) == '0)
  else $error("cw_timer: timer both armed and pending");

  // Check that the unit only sleeps with nothing to deliver
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !expiry_valid && pending == '0)
  else $error("cw_timer: idle with expiries pending");

  // Check the wheel cursor against the time base and the next event. The cursor of an empty wheel is
  // reloaded from the time base by the next arm, so it is only held to the time base while a timer is armed.
  assert property (@(posedge clk) disable iff (!rst_n) armed != '0 |-> seq_le(cursor, now_us))
  else $error("cw_timer: cursor %0d ahead of time %0d", cursor, now_us);

  assert property (@(posedge clk) disable iff (!rst_n) idle && event_valid |-> seq_lt(
      cursor, event_time
  ))
  else $error("cw_timer: next event %0d not after cursor %0d", event_time, cursor);

  assert property (@(posedge clk) disable iff (!rst_n) idle |-> event_valid == (armed != '0))
  else $error("cw_timer: event schedule does not match the armed timers");

  // Check that no control is unknown out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {busy, rx_ready, tx_ready, expiry_valid, armed, pending, event_valid}
  ))
  else $error("cw_timer: unknown control");

endmodule

bind cw_timer cw_timer_checker #(
    .TimerCount(TimerCount)
) u_cw_timer_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy),
    .rx_valid    (tcprx_cmd.valid),
    .rx_ready    (tcprx_cmd.ready),
    .rx_arm      (tcprx_cmd.data.arm),
    .rx_delay    (tcprx_cmd.data.delay_us),
    .rx_timer    ({tcprx_cmd.data.conn, tcprx_cmd.data.kind}),
    .tx_valid    (tcptx_cmd.valid),
    .tx_ready    (tcptx_cmd.ready),
    .tx_arm      (tcptx_cmd.data.arm),
    .tx_delay    (tcptx_cmd.data.delay_us),
    .tx_timer    ({tcptx_cmd.data.conn, tcptx_cmd.data.kind}),
    .expiry_valid(expiry.valid),
    .expiry_ready(expiry.ready),
    .expiry_data (expiry.data),
    .armed       (armed_q),
    .pending     (pending_q),
    .event_valid (event_valid_q),
    .event_time  (event_time_q),
    .cursor      (cursor_q),
    .now_us      (now_us),
    .idle        (state_q == 4'd0)
);
