// Top-level testbench

module tb_top;

  timeunit 1ps; timeprecision 1ps;

  import dtx_pkg::*;
  import dtx_tb_pkg::*;
  import dtx_test_pkg::*;

  dtx_clock_if clock ();
  dtx_axis_if channel0 ();
  dtx_axis_if channel1 ();
  dtx_axis_if cpu ();
  dtx_axis_if output0 ();
  dtx_axis_if output1 ();
  dtx_axis_if punt ();
  dtx_axil_if bus ();

  logic [NUM_CHANNELS-1:0] s_axis_tready;
`ifdef DTX_EGRESS
  localparam bit EGRESS_BUILD = 1'b1;
  logic [NUM_CHANNELS-1:0] m_axis_tuser;
`else
  localparam bit EGRESS_BUILD = 1'b0;
  tm_user_t [NUM_CHANNELS-1:0] m_axis_tuser;
`endif
  logic [NUM_CHANNELS-1:0][AXIS_DATA_W-1:0] m_axis_tdata;
  logic [NUM_CHANNELS-1:0][BEAT_BYTES-1:0] m_axis_tkeep;
  logic [NUM_CHANNELS-1:0] m_axis_tlast;
  logic [NUM_CHANNELS-1:0] m_axis_tvalid;
  punt_user_t m_punt_tuser;
  longint unsigned timeout;
  dtx_env env;

  // Generate the 320 MHz clock and count rising edges
  initial begin
    clock.clk   = 1'b0;
    clock.cycle = 0;
    forever begin
      #1563;
      clock.clk   = 1'b1;
      clock.cycle = clock.cycle + 1;
      #1562;
      clock.clk = 1'b0;
    end
  end

  // Pick the build under test
`ifdef DTX_EGRESS
  dtx_egress_top dut (
      .clk_i           (clock.clk),
      .rst_ni          (clock.rst_n),
      .s_axis_tdata_i  ({channel1.tdata, channel0.tdata}),
      .s_axis_tkeep_i  ({channel1.tkeep, channel0.tkeep}),
      .s_axis_tlast_i  ({channel1.tlast, channel0.tlast}),
      .s_axis_tuser_i  ({
                         tm_user_t'(channel1.tuser[$bits(tm_user_t)-1:0]),
                         tm_user_t'(channel0.tuser[$bits(tm_user_t)-1:0])
                       }),
`else
  dtx_ingress_top dut (
      .clk_i           (clock.clk),
      .rst_ni          (clock.rst_n),
      .s_axis_tdata_i  ({channel1.tdata, channel0.tdata}),
      .s_axis_tkeep_i  ({channel1.tkeep, channel0.tkeep}),
      .s_axis_tlast_i  ({channel1.tlast, channel0.tlast}),
      .s_axis_tuser_i  ({channel1.tuser[0], channel0.tuser[0]}),
`endif
      .s_axis_tvalid_i ({channel1.tvalid, channel0.tvalid}),
      .s_axis_tready_o (s_axis_tready),
      .s_cpu_tdata_i   (cpu.tdata),
      .s_cpu_tkeep_i   (cpu.tkeep),
      .s_cpu_tlast_i   (cpu.tlast),
      .s_cpu_tuser_i   (cpu_user_t'(cpu.tuser[1:0])),
      .s_cpu_tvalid_i  (cpu.tvalid),
      .s_cpu_tready_o  (cpu.tready),
      .m_axis_tdata_o  (m_axis_tdata),
      .m_axis_tkeep_o  (m_axis_tkeep),
      .m_axis_tlast_o  (m_axis_tlast),
      .m_axis_tuser_o  (m_axis_tuser),
      .m_axis_tvalid_o (m_axis_tvalid),
      .m_axis_tready_i ({output1.tready, output0.tready}),
      .m_punt_tdata_o  (punt.tdata),
      .m_punt_tkeep_o  (punt.tkeep),
      .m_punt_tlast_o  (punt.tlast),
      .m_punt_tuser_o  (m_punt_tuser),
      .m_punt_tvalid_o (punt.tvalid),
      .m_punt_tready_i (punt.tready),
      .s_axil_awaddr_i (bus.awaddr),
      .s_axil_awvalid_i(bus.awvalid),
      .s_axil_awready_o(bus.awready),
      .s_axil_wdata_i  (bus.wdata),
      .s_axil_wstrb_i  (bus.wstrb),
      .s_axil_wvalid_i (bus.wvalid),
      .s_axil_wready_o (bus.wready),
      .s_axil_bresp_o  (bus.bresp),
      .s_axil_bvalid_o (bus.bvalid),
      .s_axil_bready_i (bus.bready),
      .s_axil_araddr_i (bus.araddr),
      .s_axil_arvalid_i(bus.arvalid),
      .s_axil_arready_o(bus.arready),
      .s_axil_rdata_o  (bus.rdata),
      .s_axil_rresp_o  (bus.rresp),
      .s_axil_rvalid_o (bus.rvalid),
      .s_axil_rready_i (bus.rready)
  );

  // Spread the packed outputs over the sink interfaces
  assign channel0.tready = s_axis_tready[0];
  assign channel1.tready = s_axis_tready[1];
  assign output0.tdata = m_axis_tdata[0];
  assign output0.tkeep = m_axis_tkeep[0];
  assign output0.tlast = m_axis_tlast[0];
  assign output0.tuser = 128'(m_axis_tuser[0]);
  assign output0.tvalid = m_axis_tvalid[0];
  assign output1.tdata = m_axis_tdata[1];
  assign output1.tkeep = m_axis_tkeep[1];
  assign output1.tlast = m_axis_tlast[1];
  assign output1.tuser = 128'(m_axis_tuser[1]);
  assign output1.tvalid = m_axis_tvalid[1];
  assign punt.tuser = 128'(m_punt_tuser);

  // Check that no port takes a transfer in reset. The first rising edge is skipped because with
  // random initial state the simulator applies a reset that was already low at time zero only at
  // that edge, while the silicon holds it from the start.
  int unsigned reset_edges = 0;

  always @(posedge clock.clk) begin
    if (reset_edges < 2) reset_edges++;
    if (reset_edges > 1 && clock.rst_n === 1'b0) begin
      if (s_axis_tready !== '0 || cpu.tready !== 1'b0)
        dtx_report::error("stream tready asserted in reset");
      if (bus.awready === 1'b1 || bus.wready === 1'b1 || bus.arready === 1'b1)
        dtx_report::error("AXI4-Lite ready asserted in reset");
      if (m_axis_tvalid !== '0 || punt.tvalid === 1'b1)
        dtx_report::error("output tvalid asserted in reset");
    end
  end

  // Stop a test that runs too long
  always @(posedge clock.clk) begin
    if (clock.cycle > timeout) begin
      dtx_report::error($sformatf("watchdog: no end after %0d cycles", timeout));
      env.finish();
    end
  end

  initial begin
    if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 4_000_000;
    env = new(clock, channel0, channel1, cpu, output0, output1, punt, bus, EGRESS_BUILD);
    env.run();
  end

endmodule
