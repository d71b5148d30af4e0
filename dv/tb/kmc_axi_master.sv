package kmc_axi_pkg;

  // REFERENCE MODEL
  import "DPI-C" function void txn_seed(input int seed);
  import "DPI-C" function int unsigned txn_rand();
  import "DPI-C" context function void txn_configure(input bit [255:0] map, input int num_ports,
                                             input int num_channels, input int ecc_enable);
  import "DPI-C" function void txn_set_unwritten(input int mode, input int value);
  import "DPI-C" function void txn_clear();
  import "DPI-C" function int txn_decode(input longint addr, output int channel, output int rank,
                                         output int bank, output int row, output int lcol);
  import "DPI-C" function longint txn_encode(input int channel, input int rank, input int bank,
                                             input int row, input int lcol);
  import "DPI-C" function int txn_write_new(input int port, input int id, input longint addr,
                                            input int len, input int size, input int burst,
                                            input int strb_mode);
  import "DPI-C" function void txn_write_beat(input int handle, input int beat,
                                              output bit [255:0] data, output bit [31:0] strb);
  import "DPI-C" function void txn_aw_accept(input int handle, input longint cycle);
  import "DPI-C" function int txn_aw_done(input int handle);
  import "DPI-C" function int txn_write_done(input int handle);
  import "DPI-C" function void txn_w_accept(input int handle, input int beat, input longint cycle);
  import "DPI-C" function int txn_b(input int port, input int id, input int resp,
                                    input longint cycle);
  import "DPI-C" function int txn_read_new(input int port, input int id, input longint addr,
                                           input int len, input int size, input int burst);
  import "DPI-C" function void txn_ar_accept(input int handle, input longint cycle);
  import "DPI-C" context function int txn_r(input int port, input int id, input bit [255:0] data,
                                    input int resp, input int last, input longint cycle);
  import "DPI-C" function int txn_outstanding(input int port);
  import "DPI-C" function longint txn_oldest(input int port, input int print);
  import "DPI-C" function longint txn_checked();
  import "DPI-C" function int txn_errors();
  import "DPI-C" function longint txn_lines(input int kind);
  import "DPI-C" function void txn_report();

  localparam int MAX_PORTS = 4;

  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR = 1;
  localparam int BURST_WRAP = 2;

  localparam int UNWRITTEN_ANY = 0;
  localparam int UNWRITTEN_CONSTANT = 1;
  localparam int UNWRITTEN_PATTERN = 2;

  localparam int STRB_FULL = 0;
  localparam int STRB_RANDOM = 1;
  localparam int STRB_SPARSE = 2;
  localparam int STRB_MIXED = 3;
  localparam int STRB_LANE_SET = 16;  // plus k: every fourth byte from byte k
  localparam int STRB_HOLE = 64;  // plus k: every byte but byte k of the line

  typedef struct {
    int          handle;
    int          seq;
    bit [7:0]    id;
    bit [39:0]   addr;
    bit [7:0]    len;
    bit [2:0]    size;
    bit [1:0]    burst;
    bit [3:0]    qos;
    bit          urgent;
    bit          lock;
  } axi_cmd_t;

  typedef struct {
    int handle;
    int beat;
    int seq;
    bit last;
  } axi_wbeat_t;

  // STIMULUS QUEUES
  axi_cmd_t   ar_queue[MAX_PORTS][$];
  axi_cmd_t   aw_queue[MAX_PORTS][$];
  axi_wbeat_t w_queue[MAX_PORTS][$];
  int         write_seq[MAX_PORTS];
  int         aw_presented[MAX_PORTS];
  bit         present_at_release[MAX_PORTS];  // queue heads go out with the edge that ends reset

  // KNOBS
  int valid_pct[MAX_PORTS] = '{default: 100};
  int rready_pct[MAX_PORTS] = '{default: 100};
  int bready_pct[MAX_PORTS] = '{default: 100};
  int w_lead_pct[MAX_PORTS] = '{default: 50};
  int max_reads[MAX_PORTS] = '{default: 64};
  int max_writes[MAX_PORTS] = '{default: 64};

  // STATE SHARED WITH THE TESTBENCH
  longint cycle;
  int     reads_open[MAX_PORTS];
  int     writes_open[MAX_PORTS];
  longint last_response[MAX_PORTS];

  function automatic bit chance(int pct);
    if (pct >= 100) return 1'b1;
    if (pct <= 0) return 1'b0;
    return (txn_rand() % 100) < pct;
  endfunction

  function automatic int unsigned range(int unsigned low, int unsigned high);
    return low + txn_rand() % (high - low + 1);
  endfunction

  function automatic void queue_read(int port, int id, longint addr, int len, int size, int burst,
                                     int qos = 0, bit urgent = 1'b0, bit lock = 1'b0);
    axi_cmd_t cmd;
    cmd.handle = txn_read_new(port, id, addr, len, size, burst);
    cmd.seq = 0;
    cmd.id = 8'(id);
    cmd.addr = 40'(addr);
    cmd.len = 8'(len - 1);
    cmd.size = 3'(size);
    cmd.burst = 2'(burst);
    cmd.qos = 4'(qos);
    cmd.urgent = urgent;
    cmd.lock = lock;
    ar_queue[port].push_back(cmd);
  endfunction

  function automatic int queue_write(int port, int id, longint addr, int len, int size, int burst,
                                      int strb_mode = STRB_FULL, int qos = 0, bit urgent = 1'b0,
                                      bit lock = 1'b0);
    axi_cmd_t cmd;
    axi_wbeat_t beat;
    cmd.handle = txn_write_new(port, id, addr, len, size, burst, strb_mode);
    cmd.seq = write_seq[port]++;
    cmd.id = 8'(id);
    cmd.addr = 40'(addr);
    cmd.len = 8'(len - 1);
    cmd.size = 3'(size);
    cmd.burst = 2'(burst);
    cmd.qos = 4'(qos);
    cmd.urgent = urgent;
    cmd.lock = lock;
    aw_queue[port].push_back(cmd);
    for (int i = 0; i < len; i++) begin
      beat.handle = cmd.handle;
      beat.beat = i;
      beat.seq = cmd.seq;
      beat.last = (i == len - 1);
      w_queue[port].push_back(beat);
    end
    return cmd.handle;
  endfunction

  function automatic int pending(int port);
    return ar_queue[port].size() + aw_queue[port].size() + txn_outstanding(port);
  endfunction

  function automatic void flush(int port);
    ar_queue[port].delete();
    aw_queue[port].delete();
    w_queue[port].delete();
    write_seq[port] = 0;
    aw_presented[port] = 0;
    present_at_release[port] = 1'b0;
    reads_open[port] = 0;
    writes_open[port] = 0;
  endfunction

endpackage

module kmc_axi_master #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic [  7:0] awid,
    output logic [ 39:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         awlock,
    output logic [  3:0] awcache,
    output logic [  2:0] awprot,
    output logic [  3:0] awqos,
    output logic         awurgent,
    output logic         awvalid,
    input  logic         awready,
    output logic [255:0] wdata,
    output logic [ 31:0] wstrb,
    output logic         wlast,
    output logic         wvalid,
    input  logic         wready,
    input  logic [  7:0] bid,
    input  logic [  1:0] bresp,
    input  logic         bvalid,
    output logic         bready,
    output logic [  7:0] arid,
    output logic [ 39:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    output logic         arlock,
    output logic [  3:0] arcache,
    output logic [  2:0] arprot,
    output logic [  3:0] arqos,
    output logic         arurgent,
    output logic         arvalid,
    input  logic         arready,
    input  logic [  7:0] rid,
    input  logic [255:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast,
    input  logic         rvalid,
    output logic         rready
);
  import kmc_axi_pkg::*;

  int ar_handle;
  int aw_handle;
  axi_wbeat_t w_beat;
  int r_beats;
  int flip_beat;  // +flip_r_beat=N corrupts R beat N of port 0 to prove the checks can fail

  initial if (PORT != 0 || !$value$plusargs("flip_r_beat=%d", flip_beat)) flip_beat = -1;

  assign awcache = 4'b0011;
  assign awprot  = 3'b000;
  assign arcache = 4'b0011;
  assign arprot  = 3'b000;

  // PRESENTING REQUESTS
  // Address channel fields in the order of the AR and AW ports
  function automatic bit [66:0] address_fields(axi_cmd_t cmd);
    return {cmd.id, cmd.addr, cmd.len, cmd.size, cmd.burst, cmd.lock, cmd.qos, cmd.urgent};
  endfunction

  task automatic present_ar();
    axi_cmd_t cmd;
    cmd = ar_queue[PORT].pop_front();
    ar_handle = cmd.handle;
    arvalid <= 1'b1;
    {arid, araddr, arlen, arsize, arburst, arlock, arqos, arurgent} <= address_fields(cmd);
  endtask

  task automatic present_aw();
    axi_cmd_t cmd;
    cmd = aw_queue[PORT].pop_front();
    aw_handle = cmd.handle;
    aw_presented[PORT] = cmd.seq + 1;
    writes_open[PORT]++;
    awvalid <= 1'b1;
    {awid, awaddr, awlen, awsize, awburst, awlock, awqos, awurgent} <= address_fields(cmd);
  endtask

  task automatic present_w();
    bit [255:0] data;
    bit [ 31:0] strb;
    w_beat = w_queue[PORT].pop_front();
    txn_write_beat(w_beat.handle, w_beat.beat, data, strb);
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    wlast  <= w_beat.last;
  endtask

  always @(posedge clk) begin
    bit [255:0] data;
    int         unused;

    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;

      // The test sets the flag just before the edge whose rst_n <= 1 ends reset, so the
      // controller samples these valids together with its first rst_n high.
      if (present_at_release[PORT]) begin
        present_at_release[PORT] = 1'b0;
        if (ar_queue[PORT].size() != 0) present_ar();
        if (aw_queue[PORT].size() != 0) present_aw();
        if (w_queue[PORT].size() != 0 && w_queue[PORT][0].seq < aw_presented[PORT]) present_w();
      end
    end else begin

      // READ ADDRESS
      if (arvalid && arready) begin
        txn_ar_accept(ar_handle, cycle);
        reads_open[PORT]++;
        arvalid <= 1'b0;
      end
      if ((!arvalid || arready) && ar_queue[PORT].size() != 0 && reads_open[PORT] < max_reads[PORT]
          && chance(valid_pct[PORT]))
        present_ar();

      // WRITE ADDRESS
      if (awvalid && awready) begin
        txn_aw_accept(aw_handle, cycle);
        awvalid <= 1'b0;
      end
      if ((!awvalid || awready) && aw_queue[PORT].size() != 0
          && writes_open[PORT] < max_writes[PORT] && chance(valid_pct[PORT]))
        present_aw();

      // WRITE DATA
      // W may lead its AW, but only within the knob, so both orders are exercised.
      if (wvalid && wready) begin
        txn_w_accept(w_beat.handle, w_beat.beat, cycle);
        wvalid <= 1'b0;
      end
      if ((!wvalid || wready) && w_queue[PORT].size() != 0 && chance(valid_pct[PORT])
          && (w_queue[PORT][0].seq < aw_presented[PORT] || chance(w_lead_pct[PORT])))
        present_w();

      // READ DATA
      if (rvalid && rready) begin
        data = rdata;
        if (r_beats++ == flip_beat) data = data ^ {8{32'h0101_0101}};
        unused = txn_r(PORT, int'(rid), data, int'(rresp), int'(rlast), cycle);
        last_response[PORT] = cycle;
        if (rlast && reads_open[PORT] > 0) reads_open[PORT]--;
      end
      rready <= chance(rready_pct[PORT]);

      // WRITE RESPONSE
      if (bvalid && bready) begin
        unused = txn_b(PORT, int'(bid), int'(bresp), cycle);
        last_response[PORT] = cycle;
        if (writes_open[PORT] > 0) writes_open[PORT]--;
      end
      bready <= chance(bready_pct[PORT]);
    end
  end

endmodule
