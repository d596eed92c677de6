// Dentex-PP ingress build

module dtx_ingress_top
  import dtx_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Channel inputs
    input  logic     [NUM_CHANNELS-1:0][AXIS_DATA_W-1:0] s_axis_tdata_i,
    input  logic     [NUM_CHANNELS-1:0][ BEAT_BYTES-1:0] s_axis_tkeep_i,
    input  logic     [NUM_CHANNELS-1:0]                  s_axis_tlast_i,
    input  logic     [NUM_CHANNELS-1:0]                  s_axis_tuser_i,
    input  logic     [NUM_CHANNELS-1:0]                  s_axis_tvalid_i,
    output logic     [NUM_CHANNELS-1:0]                  s_axis_tready_o,
    // CPU injection
    input  logic      [AXIS_DATA_W-1:0] s_cpu_tdata_i,
    input  logic      [ BEAT_BYTES-1:0] s_cpu_tkeep_i,
    input  logic                        s_cpu_tlast_i,
    input  cpu_user_t                   s_cpu_tuser_i,
    input  logic                        s_cpu_tvalid_i,
    output logic                        s_cpu_tready_o,
    // Traffic manager outputs
    output logic     [NUM_CHANNELS-1:0][AXIS_DATA_W-1:0] m_axis_tdata_o,
    output logic     [NUM_CHANNELS-1:0][ BEAT_BYTES-1:0] m_axis_tkeep_o,
    output logic     [NUM_CHANNELS-1:0]                  m_axis_tlast_o,
    output tm_user_t [NUM_CHANNELS-1:0]                  m_axis_tuser_o,
    output logic     [NUM_CHANNELS-1:0]                  m_axis_tvalid_o,
    input  logic     [NUM_CHANNELS-1:0]                  m_axis_tready_i,
    // CPU punt
    output logic       [AXIS_DATA_W-1:0] m_punt_tdata_o,
    output logic       [ BEAT_BYTES-1:0] m_punt_tkeep_o,
    output logic                         m_punt_tlast_o,
    output punt_user_t                   m_punt_tuser_o,
    output logic                         m_punt_tvalid_o,
    input  logic                         m_punt_tready_i,
    // AXI4-Lite
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i
);

  logic     [NUM_SOURCES-1:0][AXIS_DATA_W-1:0] in_tdata;
  logic     [NUM_SOURCES-1:0][ BEAT_BYTES-1:0] in_tkeep;
  logic     [NUM_SOURCES-1:0]                  in_tlast;
  fe_user_t [NUM_SOURCES-1:0]                  in_tuser;
  logic     [NUM_SOURCES-1:0]                  in_tvalid;
  logic     [NUM_SOURCES-1:0]                  in_tready;

  // Map channel and CPU sideband
  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      in_tdata[ch] = s_axis_tdata_i[ch];
      in_tkeep[ch] = s_axis_tkeep_i[ch];
      in_tlast[ch] = s_axis_tlast_i[ch];
      in_tuser[ch] = '0;
      in_tuser[ch].out_channel = 1'(ch);
      in_tuser[ch].error = s_axis_tuser_i[ch];
      in_tvalid[ch] = s_axis_tvalid_i[ch];
    end
    in_tdata[SRC_CPU] = s_cpu_tdata_i;
    in_tkeep[SRC_CPU] = s_cpu_tkeep_i;
    in_tlast[SRC_CPU] = s_cpu_tlast_i;
    in_tuser[SRC_CPU] = '0;
    in_tuser[SRC_CPU].out_channel = s_cpu_tuser_i.out_channel;
    in_tuser[SRC_CPU].error = s_cpu_tuser_i.error;
    in_tvalid[SRC_CPU] = s_cpu_tvalid_i;
  end

  assign s_axis_tready_o = in_tready[NUM_CHANNELS-1:0];
  assign s_cpu_tready_o  = in_tready[SRC_CPU];

  dtx_core #(
      .BUILD     (BUILD_INGRESS),
      .NUM_STAGES(INGRESS_STAGES),
      .FEATURES  (INGRESS_FEATURES)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_tdata_i       (in_tdata),
      .s_tkeep_i       (in_tkeep),
      .s_tlast_i       (in_tlast),
      .s_tuser_i       (in_tuser),
      .s_tvalid_i      (in_tvalid),
      .s_tready_o      (in_tready),
      .m_tdata_o       (m_axis_tdata_o),
      .m_tkeep_o       (m_axis_tkeep_o),
      .m_tlast_o       (m_axis_tlast_o),
      .m_tuser_o       (m_axis_tuser_o),
      .m_tvalid_o      (m_axis_tvalid_o),
      .m_tready_i      (m_axis_tready_i),
      .m_punt_tdata_o  (m_punt_tdata_o),
      .m_punt_tkeep_o  (m_punt_tkeep_o),
      .m_punt_tlast_o  (m_punt_tlast_o),
      .m_punt_tuser_o  (m_punt_tuser_o),
      .m_punt_tvalid_o (m_punt_tvalid_o),
      .m_punt_tready_i (m_punt_tready_i),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i)
  );

endmodule
