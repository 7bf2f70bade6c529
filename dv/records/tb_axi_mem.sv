module tb_axi_mem (
    input  logic         clk,
    input  logic         rst,
    input  logic [  3:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  // KNOBS
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_delay_min = 1;
  int unsigned b_delay_max = 4;
  longint unsigned error_lo = 0;  // bursts starting in [error_lo, error_hi) fail once
  longint unsigned error_hi = 0;
  int unsigned errors_left = 0;

  // STATE
  logic [7:0] mem[longint unsigned];
  typedef struct {
    longint unsigned addr;
    int unsigned len;
  } burst_t;
  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
  } resp_t;

  burst_t aw_q[$];
  resp_t b_q[$];
  int unsigned beat;
  longint unsigned cycle;
  int unsigned protocol_errors;
  int unsigned bursts_done;
  int unsigned outstanding;  // address accepted, response not yet taken
  int unsigned zero_strobe_beats;
  bit mark_next_aw = 1'b0;  // record the open bursts seen by the next address
  int mark_skip = 0;  // addresses to pass over before that one
  int marked_outstanding = -1;

  // OBSERVED ON THE BUS
  logic aw_hold;
  logic [63:0] aw_addr_hold;
  logic [7:0] aw_len_hold;
  logic w_hold;
  logic [127:0] w_data_hold;
  logic w_last_hold;

  function automatic logic [255:0] read_record(longint unsigned addr);
    logic [255:0] value;
    for (int i = 0; i < 32; i++) begin
      value[i*8+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'h00;
    end
    return value;
  endfunction

  function automatic void clear();
    mem.delete();
  endfunction

  task automatic flag(string text);
    protocol_errors++;
    $error("axi memory: %s at cycle %0d", text, cycle);
  endtask

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = 2'b00;
    bid = 4'd0;
    beat = 0;
    cycle = 0;
    protocol_errors = 0;
    bursts_done = 0;
    outstanding = 0;
    zero_strobe_beats = 0;
    aw_hold = 1'b0;
    w_hold = 1'b0;
  end

  // The interconnect forgets every transaction in flight at its reset.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      aw_q.delete();
      b_q.delete();
      beat = 0;
      outstanding = 0;
      bvalid  <= 1'b0;
      aw_hold <= 1'b0;
      w_hold  <= 1'b0;
    end else begin
      transfer();
    end
    awready <= ($urandom_range(99) < aw_ready_pct);
    wready  <= ($urandom_range(99) < w_ready_pct);
  end

  task automatic transfer();
    // Valid must stay up with stable payload until taken.
    if (aw_hold && !(awvalid && awaddr == aw_addr_hold && awlen == aw_len_hold)) begin
      flag("AW changed or dropped before the handshake");
    end
    if (w_hold && !(wvalid && wdata == w_data_hold && wlast == w_last_hold)) begin
      flag("W changed or dropped before the handshake");
    end
    aw_hold <= !rst && awvalid && !awready;
    aw_addr_hold <= awaddr;
    aw_len_hold <= awlen;
    w_hold <= !rst && wvalid && !wready;
    w_data_hold <= wdata;
    w_last_hold <= wlast;

    // ADDRESS
    if (awvalid && awready) begin
      burst_t burst;
      burst.addr = awaddr;
      burst.len  = awlen;
      if (awid != 4'd0) flag("AWID not zero");
      if (awsize != 3'b100) flag("AWSIZE not 16 bytes");
      if (awburst != 2'b01) flag("AWBURST not INCR");
      if (awlen > 8'd15) flag("burst longer than 16 beats");
      if (awaddr[3:0] != 4'd0) flag("address not beat aligned");
      if ((awaddr[11:0] + (awlen + 1) * 16) > 4096) flag("burst crosses 4 KB");
      aw_q.push_back(burst);
      if (mark_next_aw && mark_skip > 0) begin
        mark_skip--;
      end else if (mark_next_aw) begin
        marked_outstanding = outstanding;
        mark_next_aw = 1'b0;
      end
      outstanding++;
    end

    // DATA
    if (wvalid && wready) begin
      if (aw_q.size() == 0) begin
        flag("W beat without an address");
      end else begin
        burst_t head;
        head = aw_q[0];
        for (int i = 0; i < 16; i++) begin
          if (wstrb[i]) begin
            mem[head.addr+beat*16+i] = wdata[i*8+:8];
          end
        end
        if (wstrb == 16'd0) zero_strobe_beats++;
        else if (wstrb != 16'hFFFF) flag("partial strobe");
        if (wlast != (beat == head.len)) flag("WLAST misplaced");
        if (beat == head.len) begin
          resp_t response;
          response.due  = cycle + b_delay_min + $urandom_range(b_delay_max - b_delay_min);
          response.resp = 2'b00;
          if (errors_left != 0 && head.addr >= error_lo && head.addr < error_hi) begin
            response.resp = 2'b10;
            errors_left--;
          end
          b_q.push_back(response);
          void'(aw_q.pop_front());
          beat = 0;
          bursts_done++;
        end else begin
          beat++;
        end
      end
    end

    // RESPONSE
    if (bvalid && bready) begin
      void'(b_q.pop_front());
      outstanding--;
    end
    if (!bvalid || bready) begin
      if (b_q.size() > 0 && b_q[0].due <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0].resp;
      end else begin
        bvalid <= 1'b0;
      end
    end
  endtask

endmodule
