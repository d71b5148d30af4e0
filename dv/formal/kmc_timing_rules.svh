  // TIMING SET RULES
  // Short timings keep every interval within the induction depth. The
  // column spacings are bounded only where the harness sets SHORT_COLUMNS.
  localparam [7:0] SHORT_MAX = 8'd12;
  localparam [7:0] FAW_MAX = 8'd24;
  localparam [11:0] REF_MAX = 12'd16;

  reg [`KMC_TSET_W-1:0] prev_set0;
  reg [`KMC_TSET_W-1:0] prev_set1;

  always @(posedge clk) begin
    prev_set0 <= timing_set0;
    prev_set1 <= timing_set1;
  end

  always @(posedge clk) begin
    assume (timing_set0[`KMC_T_RCD] <= SHORT_MAX && timing_set1[`KMC_T_RCD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RPPB] <= SHORT_MAX && timing_set1[`KMC_T_RPPB] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RPAB] <= SHORT_MAX && timing_set1[`KMC_T_RPAB] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RAS] <= SHORT_MAX && timing_set1[`KMC_T_RAS] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RC] <= SHORT_MAX && timing_set1[`KMC_T_RC] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_RRD] <= SHORT_MAX && timing_set1[`KMC_T_RRD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_FAW] <= FAW_MAX && timing_set1[`KMC_T_FAW] <= FAW_MAX);
    assume (timing_set0[`KMC_T_RTP] <= SHORT_MAX && timing_set1[`KMC_T_RTP] <= SHORT_MAX);
    if (SHORT_COLUMNS) begin
      assume (timing_set0[`KMC_T_CCDS] <= SHORT_MAX && timing_set1[`KMC_T_CCDS] <= SHORT_MAX);
      assume (timing_set0[`KMC_T_CCDL] <= SHORT_MAX && timing_set1[`KMC_T_CCDL] <= SHORT_MAX);
      assume (timing_set0[`KMC_T_WTRS] <= SHORT_MAX && timing_set1[`KMC_T_WTRS] <= SHORT_MAX);
      assume (timing_set0[`KMC_T_WTRL] <= SHORT_MAX && timing_set1[`KMC_T_WTRL] <= SHORT_MAX);
      assume (timing_set0[`KMC_T_RTW] <= SHORT_MAX && timing_set1[`KMC_T_RTW] <= SHORT_MAX);
      assume (timing_set0[`KMC_T_CCDR] <= SHORT_MAX && timing_set1[`KMC_T_CCDR] <= SHORT_MAX);
    end
    assume (timing_set0[`KMC_T_WR] <= SHORT_MAX && timing_set1[`KMC_T_WR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_CKE] <= SHORT_MAX && timing_set1[`KMC_T_CKE] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_XP] <= SHORT_MAX && timing_set1[`KMC_T_XP] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_SR] <= {4'd0, SHORT_MAX} && timing_set1[`KMC_T_SR] <= {4'd0, SHORT_MAX});
    assume (timing_set0[`KMC_T_XSR] <= {4'd0, SHORT_MAX} && timing_set1[`KMC_T_XSR] <= {4'd0, SHORT_MAX});
    assume (timing_set0[`KMC_T_RFCAB] <= REF_MAX && timing_set1[`KMC_T_RFCAB] <= REF_MAX);
    assume (timing_set0[`KMC_T_RFCPB] <= REF_MAX && timing_set1[`KMC_T_RFCPB] <= REF_MAX);
    assume (timing_set0[`KMC_T_PBR2ACT] <= SHORT_MAX && timing_set1[`KMC_T_PBR2ACT] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_PBR2PBR] <= SHORT_MAX && timing_set1[`KMC_T_PBR2PBR] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRD] <= SHORT_MAX && timing_set1[`KMC_T_MRD] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRW] <= SHORT_MAX && timing_set1[`KMC_T_MRW] <= SHORT_MAX);
    assume (timing_set0[`KMC_T_MRR] <= SHORT_MAX && timing_set1[`KMC_T_MRR] <= SHORT_MAX);
    if (rst_n) begin
      // Only the inactive set is written, and never while a swap is asked
      assume (timing_sel || timing_set0 == prev_set0);
      assume (!timing_sel || timing_set1 == prev_set1);
      assume (!swap_req || (timing_set0 == prev_set0 && timing_set1 == prev_set1));
    end
  end
