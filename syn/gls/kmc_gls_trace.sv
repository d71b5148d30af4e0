// Recorder of the single build's ports for the gate-level replay.
`include "kmc_gls_ports.vh"

module kmc_gls_trace #(
    parameter INPUT_W  = 1,
    parameter OUTPUT_W = 1
) (
    input wire                clk,
    input wire [ INPUT_W-1:0] inputs,
    input wire [OUTPUT_W-1:0] outputs
);

  integer trace_file = 0;
  string  trace_name;

  // Sample 0.4 ns after the falling edge, once the APB driver and the
  // combinational outputs have settled and before the next rising edge.
  initial begin
    if ($value$plusargs("gls_trace=%s", trace_name)) begin
      trace_file = $fopen(trace_name, "w");
      if (trace_file == 0) $fatal(1, "cannot open %s", trace_name);
      forever begin
        @(negedge clk);
        #0.4;
        $fwrite(trace_file, "%h %h\n", inputs, outputs);
      end
    end
  end

  final if (trace_file != 0) $fclose(trace_file);

endmodule

bind kmc_single kmc_gls_trace #(
    .INPUT_W ($bits(`KMC_GLS_INPUTS())),
    .OUTPUT_W($bits(`KMC_GLS_OUTPUTS()))
) u_gls_trace (
    .clk    (clk),
    .inputs (`KMC_GLS_INPUTS()),
    .outputs(`KMC_GLS_OUTPUTS())
);
