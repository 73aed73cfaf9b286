interface tb_dut_if
  import dkt_pkg::*;
(
  input logic clk
);

  logic                                           rst_n;

  // core ports
  logic       [   NUM_CORES-1:0]                  core_req_valid;
  logic       [   NUM_CORES-1:0]                  core_req_ready;
  core_req_t  [   NUM_CORES-1:0]                  core_req;
  logic       [   NUM_CORES-1:0]                  core_resp_valid;
  logic       [   NUM_CORES-1:0]                  core_resp_ready;
  core_resp_t [   NUM_CORES-1:0]                  core_resp;

  // axi read
  logic                                           axi_ar_valid;
  logic                                           axi_ar_ready;
  axi_ar_t                                        axi_ar;
  logic                                           axi_r_valid;
  logic                                           axi_r_ready;
  axi_r_t                                         axi_r;

  // shootdown outputs, idle in a single instance
  logic                                           up_tx_valid;
  logic       [ SDN_CLASSES-1:0]                  up_rx_credit;
  logic       [NUM_CHILDREN-1:0]                  down_tx_valid;
  logic       [NUM_CHILDREN-1:0][SDN_CLASSES-1:0] down_rx_credit;

endinterface
