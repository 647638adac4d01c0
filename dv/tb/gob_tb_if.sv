// Testbench port bundle

interface gob_tb_if (
    input logic clk
);

  import gob_pkg::*;

  // Reset and cycle count
  logic                   rst_n;
  longint                 cycle;

  // Events
  logic                   s_axis_tvalid;
  logic                   s_axis_tready;
  logic   [        255:0] s_axis_tdata;

  // Book updates
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic   [        511:0] m_axis_tdata;
  logic                   m_axis_tlast;

  // Control
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic   [  AXIL_AW-1:0] s_axil_awaddr;
  logic   [          2:0] s_axil_awprot;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic   [  AXIL_DW-1:0] s_axil_wdata;
  logic   [AXIL_DW/8-1:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic   [          1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic   [  AXIL_AW-1:0] s_axil_araddr;
  logic   [          2:0] s_axil_arprot;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic   [  AXIL_DW-1:0] s_axil_rdata;
  logic   [          1:0] s_axil_rresp;

  // Interrupt
  logic                   irq;

endinterface
