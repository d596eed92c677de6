// Testbench interfaces

// Clock, reset and cycle count
interface dtx_clock_if;
  logic clk;
  logic rst_n;
  longint unsigned cycle;
endinterface

// One AXI4-Stream port, sideband widened to 128 bits
interface dtx_axis_if;
  logic [511:0] tdata;
  logic [ 63:0] tkeep;
  logic         tlast;
  logic [127:0] tuser;
  logic         tvalid;
  logic         tready;
endinterface

// AXI4-Lite port
interface dtx_axil_if;
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface
