`include "kmc_defs.vh"

module kmc_axi_port_cover #(
    parameter NUM_CHANNELS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CHANNELS-1:0] rob_slot_available,
    input logic wbuf_entry_available,
    input logic rd_push,
    input logic rd_decerr,
    input logic rd_repeat,
    input logic wr_run_take,
    input logic wr_repeat,
    input logic wr_take,
    input logic wr_decerr,
    input logic arlock,
    input logic arvalid,
    input logic arready,
    input logic awlock,
    input logic awvalid,
    input logic awready
);

  // BUFFERS FULL
  reorder_buffer_full: cover property (@(posedge clk) rst_n && !(&rob_slot_available));
  write_buffer_full: cover property (@(posedge clk) rst_n && !wbuf_entry_available);

  // DECODE ERRORS AND EXCLUSIVE ACCESSES
  read_line_decerr: cover property (@(posedge clk) rst_n && rd_push && rd_decerr);
  write_line_decerr: cover property (@(posedge clk) rst_n && wr_take && wr_decerr);
  exclusive_read: cover property (@(posedge clk) rst_n && arvalid && arready && arlock);
  exclusive_write: cover property (@(posedge clk) rst_n && awvalid && awready && awlock);

  // WRAP BURSTS BACK IN THEIR FIRST LINE
  read_line_repeat: cover property (@(posedge clk) rst_n && rd_push && rd_repeat);
  write_line_repeat: cover property (@(posedge clk) rst_n && wr_run_take && wr_repeat);

endmodule

bind kmc_axi_port kmc_axi_port_cover #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_kmc_axi_port_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rob_slot_available  (rob_slot_available),
    .wbuf_entry_available(u_wbuf.entry_available),
    .rd_push             (rd_push),
    .rd_decerr           (rd_decerr),
    .rd_repeat           (rd_run_repeat),
    .wr_run_take         (wr_run_take),
    .wr_repeat           (wr_run_repeat),
    .wr_take             (line_take),
    .wr_decerr           (wr_decerr),
    .arlock              (s_axi_arlock),
    .arvalid             (s_axi_arvalid),
    .arready             (s_axi_arready),
    .awlock              (s_axi_awlock),
    .awvalid             (s_axi_awvalid),
    .awready             (s_axi_awready)
);
