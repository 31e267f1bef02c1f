// Testbench port bundle

interface gz_tb_if (
    input logic clk
);
  logic rst_n;
  logic [63:0] time_ns;

  // Venue ports
  logic [15:0] venue_tvalid;
  logic [15:0] venue_tready;
  logic [15:0][255:0] venue_tdata;

  // Egress port, sized for the wider build
  logic egress_tvalid;
  logic egress_tready;
  logic [1023:0] egress_tdata;

  // Taps of the bound checkers, driven only where the RTL is simulated
  logic table_op_valid;
  gz_pkg::op_kind_e table_op_kind;
  logic [15:0] late_refill;
  logic [15:0] spare_release;

  // Control port
  logic [11:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [11:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
endinterface
