module atk_timebase_chk (
    input logic        clk,
    input logic        rst,
    input logic        now_valid,
    input logic        cnt_time_step,
    input logic        load,
    input logic [63:0] cmp_ts_reg,
    input logic [63:0] now_ts,
    input logic [31:0] cfg_tick
);

  // CYCLES SINCE RESET
  // A property that looks back N cycles is checked only from the Nth cycle
  // after rst, because before that $past still returns values from before it.
  int since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 3) since_reset <= since_reset + 1;
  end

  a_valid_stays :
  assert property (@(posedge clk) disable iff (rst) now_valid |=> now_valid)
  else $error("atk_timebase_chk: now_valid fell");

  a_step_after_lock :
  assert property (@(posedge clk) disable iff (rst) cnt_time_step |-> now_valid)
  else $error("atk_timebase_chk: time step before the first anchor");

  a_load_value :
  assert property (@(posedge clk) disable iff (rst) load |=> now_ts == $past(cmp_ts_reg))
  else $error("atk_timebase_chk: now_ts does not show the loaded anchor");

  // now_ts moves by the tick applied three edges before
  a_advance :
  assert property (@(posedge clk) disable iff (rst)
      since_reset >= 3 && $past(now_valid, 2) && !$past(load) && !$past(load, 2) |-> now_ts == $past(now_ts) + {32'd0, $past(cfg_tick, 3)})
  else $error("atk_timebase_chk: now_ts did not advance by the tick");

endmodule

bind atk_timebase atk_timebase_chk chk (
    .clk          (clk),
    .rst          (rst),
    .now_valid    (now_valid),
    .cnt_time_step(cnt_time_step),
    .load         (load),
    .cmp_ts_reg   (cmp_ts_reg),
    .now_ts       (now_ts),
    .cfg_tick     (cfg_tick)
);
