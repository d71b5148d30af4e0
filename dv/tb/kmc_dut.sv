// Testbench view of either build with flat port vectors.
`include "kmc_defs.vh"
`include "kmc_dut_macros.svh"

module kmc_dut #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CHANNELS = 2,
    parameter ECC_PRESENT  = 1
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    output wire                                       irq,

    // AXI PORTS, PORT p IN FIELD p
    input  wire [NUM_PORTS*`KMC_ID_W-1:0]             s_axi_awid,
    input  wire [NUM_PORTS*`KMC_ADDR_W-1:0]           s_axi_awaddr,
    input  wire [NUM_PORTS*`KMC_LEN_W-1:0]            s_axi_awlen,
    input  wire [NUM_PORTS*3-1:0]                     s_axi_awsize,
    input  wire [NUM_PORTS*2-1:0]                     s_axi_awburst,
    input  wire [NUM_PORTS-1:0]                       s_axi_awlock,
    input  wire [NUM_PORTS*4-1:0]                     s_axi_awcache,
    input  wire [NUM_PORTS*3-1:0]                     s_axi_awprot,
    input  wire [NUM_PORTS*`KMC_QOS_W-1:0]            s_axi_awqos,
    input  wire [NUM_PORTS-1:0]                       s_axi_awurgent,
    input  wire [NUM_PORTS-1:0]                       s_axi_awvalid,
    output wire [NUM_PORTS-1:0]                       s_axi_awready,
    input  wire [NUM_PORTS*`KMC_DATA_W-1:0]           s_axi_wdata,
    input  wire [NUM_PORTS*`KMC_STRB_W-1:0]           s_axi_wstrb,
    input  wire [NUM_PORTS-1:0]                       s_axi_wlast,
    input  wire [NUM_PORTS-1:0]                       s_axi_wvalid,
    output wire [NUM_PORTS-1:0]                       s_axi_wready,
    output wire [NUM_PORTS*`KMC_ID_W-1:0]             s_axi_bid,
    output wire [NUM_PORTS*`KMC_RESP_W-1:0]           s_axi_bresp,
    output wire [NUM_PORTS-1:0]                       s_axi_bvalid,
    input  wire [NUM_PORTS-1:0]                       s_axi_bready,
    input  wire [NUM_PORTS*`KMC_ID_W-1:0]             s_axi_arid,
    input  wire [NUM_PORTS*`KMC_ADDR_W-1:0]           s_axi_araddr,
    input  wire [NUM_PORTS*`KMC_LEN_W-1:0]            s_axi_arlen,
    input  wire [NUM_PORTS*3-1:0]                     s_axi_arsize,
    input  wire [NUM_PORTS*2-1:0]                     s_axi_arburst,
    input  wire [NUM_PORTS-1:0]                       s_axi_arlock,
    input  wire [NUM_PORTS*4-1:0]                     s_axi_arcache,
    input  wire [NUM_PORTS*3-1:0]                     s_axi_arprot,
    input  wire [NUM_PORTS*`KMC_QOS_W-1:0]            s_axi_arqos,
    input  wire [NUM_PORTS-1:0]                       s_axi_arurgent,
    input  wire [NUM_PORTS-1:0]                       s_axi_arvalid,
    output wire [NUM_PORTS-1:0]                       s_axi_arready,
    output wire [NUM_PORTS*`KMC_ID_W-1:0]             s_axi_rid,
    output wire [NUM_PORTS*`KMC_DATA_W-1:0]           s_axi_rdata,
    output wire [NUM_PORTS*`KMC_RESP_W-1:0]           s_axi_rresp,
    output wire [NUM_PORTS-1:0]                       s_axi_rlast,
    output wire [NUM_PORTS-1:0]                       s_axi_rvalid,
    input  wire [NUM_PORTS-1:0]                       s_axi_rready,

    // APB
    input  wire                                       apb_psel,
    input  wire                                       apb_penable,
    input  wire                                       apb_pwrite,
    input  wire [`KMC_APB_ADDR_W-1:0]                 apb_paddr,
    input  wire [31:0]                                apb_pwdata,
    input  wire [3:0]                                 apb_pstrb,
    input  wire [2:0]                                 apb_pprot,
    output wire [31:0]                                apb_prdata,
    output wire                                       apb_pready,
    output wire                                       apb_pslverr,

    // PHY CHANNELS, CHANNEL c IN FIELD c
    output wire [NUM_CHANNELS*`KMC_SLOTS-1:0]             phy_cmd_valid,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_CMD_W-1:0]  phy_cmd_type,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_RANK_W-1:0] phy_cmd_rank,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_BANK_W-1:0] phy_cmd_bank,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_ROW_W-1:0]  phy_cmd_row,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_LCOL_W-1:0] phy_cmd_col,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_MRA_W-1:0]  phy_cmd_mra,
    output wire [NUM_CHANNELS*`KMC_SLOTS*`KMC_MRD_W-1:0]  phy_cmd_mrd,
    output wire [NUM_CHANNELS-1:0]                        phy_wr_valid,
    output wire [NUM_CHANNELS*`KMC_DATA_W-1:0]            phy_wr_data,
    output wire [NUM_CHANNELS*`KMC_STRB_W-1:0]            phy_wr_mask,
    input  wire [NUM_CHANNELS-1:0]                        phy_rd_valid,
    input  wire [NUM_CHANNELS*`KMC_DATA_W-1:0]            phy_rd_data,
    output wire [NUM_CHANNELS-1:0]                        phy_train_req,
    output wire [NUM_CHANNELS*4-1:0]                      phy_train_step,
    input  wire [NUM_CHANNELS-1:0]                        phy_train_ack,
    input  wire [NUM_CHANNELS-1:0]                        phy_train_phy_req,
    output wire [NUM_CHANNELS-1:0]                        phy_freq_req,
    output wire [NUM_CHANNELS*2-1:0]                      phy_freq_point,
    input  wire [NUM_CHANNELS-1:0]                        phy_freq_ack,
    output wire [NUM_CHANNELS-1:0]                        phy_dram_reset_n,
    input  wire [NUM_CHANNELS-1:0]                        phy_ready
);

    // The single build is picked by +define+KMC_DUT_SINGLE, so that the
    // hierarchy below u_dut.u_build is the same in both testbenches.
`ifdef KMC_DUT_SINGLE
    kmc_single u_build (
`else
    kmc_full u_build (
`endif
        .clk        (clk),
        .rst_n      (rst_n),
        .irq        (irq),
        .apb_psel   (apb_psel),
        .apb_penable(apb_penable),
        .apb_pwrite (apb_pwrite),
        .apb_paddr  (apb_paddr),
        .apb_pwdata (apb_pwdata),
        .apb_pstrb  (apb_pstrb),
        .apb_pprot  (apb_pprot),
        .apb_prdata (apb_prdata),
        .apb_pready (apb_pready),
        .apb_pslverr(apb_pslverr),
`ifdef KMC_DUT_SINGLE
        `KMC_DUT_AXI(0)
        `KMC_DUT_PHY(0)
`else
        `KMC_DUT_AXI(0)
        `KMC_DUT_AXI(1)
        `KMC_DUT_AXI(2)
        `KMC_DUT_AXI(3)
        `KMC_DUT_PHY(0),
        `KMC_DUT_PHY(1)
`endif
    );

endmodule
