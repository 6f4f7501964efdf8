// Result port: sends each queued result as four AXI4-Stream beats.
//
// Only rst_n clears this stage. Under the datapath reset it finishes the
// beat set it has started and takes no new entry, so the port keeps the
// stream rules while the queue behind it is emptied.
`include "kpd_defs.vh"

module kpd_crc_out #(
    parameter ENTRY_W = `KPD_DCI_TDATA_W + `KPD_AMAX
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dp_rst_n,
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [         ENTRY_W-1:0] s_data,
    output wire                        m_axis_dci_tvalid,
    input  wire                        m_axis_dci_tready,
    output wire [`KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata,
    output wire                        m_axis_dci_tlast
);

  localparam BEAT_W = 2;
  localparam SET_W = `KPD_DCI_TDATA_W * `KPD_DCI_BEATS;
  localparam [BEAT_W-1:0] LAST_BEAT = 2'd3;

  reg               valid_reg;
  reg  [BEAT_W-1:0] beat_reg;
  reg  [ SET_W-1:0] data_reg;

  wire              take;
  wire              last_taken;
  wire              load;

  assign take       = valid_reg & m_axis_dci_tready;
  assign last_taken = take & (beat_reg == LAST_BEAT);
  assign load       = s_valid & dp_rst_n & (~valid_reg | last_taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      beat_reg  <= {BEAT_W{1'b0}};
    end else begin
      if (load) begin
        valid_reg <= 1'b1;
        beat_reg  <= {BEAT_W{1'b0}};
      end else if (last_taken) begin
        valid_reg <= 1'b0;
        beat_reg  <= {BEAT_W{1'b0}};
      end else if (take) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // next beat moves to the bottom
  always @(posedge clk) begin
    if (load) data_reg <= {{(SET_W - ENTRY_W) {1'b0}}, s_data};
    else if (take) data_reg <= {{`KPD_DCI_TDATA_W{1'b0}}, data_reg[SET_W-1:`KPD_DCI_TDATA_W]};
  end

  assign s_ready           = load;
  assign m_axis_dci_tvalid = valid_reg;
  assign m_axis_dci_tdata  = data_reg[`KPD_DCI_TDATA_W-1:0];
  assign m_axis_dci_tlast  = valid_reg & (beat_reg == LAST_BEAT);

endmodule
