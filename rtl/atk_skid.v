// Two-entry register slice that keeps full throughput with a registered s_ready.
module atk_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              m_valid_reg;
  reg  [WIDTH-1:0] m_data_reg;
  reg              skid_valid_reg;
  reg  [WIDTH-1:0] skid_data_reg;
  reg              s_ready_reg;

  reg              m_valid_next;
  reg              skid_valid_next;
  reg              load_from_input;
  reg              load_from_skid;
  reg              load_skid;

  wire             accept = s_valid & s_ready_reg;
  wire             out_free = ~m_valid_reg | m_ready;

  // NEXT STATE
  always @* begin
    m_valid_next    = m_valid_reg;
    skid_valid_next = skid_valid_reg;
    load_from_input = 1'b0;
    load_from_skid  = 1'b0;
    load_skid       = 1'b0;

    if (skid_valid_reg) begin
      if (m_ready) begin
        m_valid_next    = 1'b1;
        skid_valid_next = 1'b0;
        load_from_skid  = 1'b1;
      end
    end else if (out_free) begin
      m_valid_next    = accept;
      load_from_input = accept;
    end else if (accept) begin
      skid_valid_next = 1'b1;
      load_skid       = 1'b1;
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b0;
    end else begin
      m_valid_reg    <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg    <= ~skid_valid_next;
    end
  end

  // DATA
  always @(posedge clk) begin
    if (load_from_skid) begin
      m_data_reg <= skid_data_reg;
    end else if (load_from_input) begin
      m_data_reg <= s_data;
    end
    if (load_skid) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
