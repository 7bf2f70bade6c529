// Clock, signals and DUT shared by the sequencer testbenches.
// The including module defines NUM_PORTS, FEED and SEQ_W.

// CLOCK AND DUT
logic clk = 1'b0;
logic rst = 1'b1;
always #1.3 clk = ~clk;

logic [NUM_PORTS-1:0] s_ev_valid;
logic [NUM_PORTS*`ATK_EV_W-1:0] s_ev_data;
logic [`ATK_FT_W-1:0] cfg_feed;
logic [63:0] now_ts;
logic [2:0] m_vd_valid;
logic [5:0] m_vd_data;
logic m_po_valid;
logic m_po_ready;
logic [`ATK_PO_W-1:0] m_po_data;
logic m_rec_valid;
logic m_rec_ready = 1'b1;
logic [1:0] m_rec_ring;
logic [255:0] m_rec_data;
logic m_rec_drop;
logic m_sk_valid;
logic [`ATK_SK_W-1:0] m_sk_data;
logic [`ATK_CF_W-1:0] cnt_feed;
logic passing;

atk_sequencer #(
    .FEED     (FEED),
    .NUM_PORTS(NUM_PORTS),
    .SEQ_W    (SEQ_W)
) dut (
    .clk        (clk),
    .rst        (rst),
    .s_ev_valid (s_ev_valid),
    .s_ev_data  (s_ev_data),
    .cfg_feed   (cfg_feed),
    .now_ts     (now_ts),
    .m_vd_valid (m_vd_valid),
    .m_vd_data  (m_vd_data),
    .m_po_valid (m_po_valid),
    .m_po_ready (m_po_ready),
    .m_po_data  (m_po_data),
    .m_rec_valid(m_rec_valid),
    .m_rec_ready(m_rec_ready),
    .m_rec_ring (m_rec_ring),
    .m_rec_data (m_rec_data),
    .m_rec_drop (m_rec_drop),
    .m_sk_valid (m_sk_valid),
    .m_sk_data  (m_sk_data),
    .cnt_feed   (cnt_feed),
    .passing    (passing)
);

// RANDOM SOURCE
int unsigned rng = 32'h1;

function automatic int unsigned next_random();
  rng = rng ^ (rng << 13);
  rng = rng ^ (rng >> 17);
  rng = rng ^ (rng << 5);
  return rng;
endfunction
