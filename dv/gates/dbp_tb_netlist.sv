// Netlist beside the RTL top

module dbp_tb_netlist
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Inputs shared with the RTL
    input logic              req_ready_i,
    input logic              redirect_valid_i,
    input redirect_t         redirect_i,
    input logic              commit_valid_i,
    input commit_t           commit_i,
    input logic              apb_psel_i,
    input logic              apb_penable_i,
    input logic              apb_pwrite_i,
    input logic       [11:0] apb_paddr_i,
    input logic       [31:0] apb_pwdata_i,
    input logic              probe_ready_i,
    input logic              probe_rsp_valid_i,
    input probe_rsp_t        probe_rsp_i,
    input logic              miss_valid_i,
    input pline_t            miss_i,
    input logic              l2_req_ready_i,
    input logic              fill_valid_i,
    input l2_fill_t          fill_i,
    input logic              refill_ready_i,
    input logic              inval_valid_i,

    // Outputs of the RTL
    input logic              rtl_req_valid_i,
    input fetch_req_t        rtl_req_i,
    input logic              rtl_flush_valid_i,
    input ftq_idx_t          rtl_flush_idx_i,
    input logic              rtl_redirect_ready_i,
    input logic              rtl_commit_ready_i,
    input logic       [31:0] rtl_apb_prdata_i,
    input logic              rtl_apb_pready_i,
    input logic              rtl_apb_pslverr_i,
    input logic              rtl_probe_valid_i,
    input vline_t            rtl_probe_i,
    input logic              rtl_miss_ready_i,
    input logic              rtl_l2_req_valid_i,
    input l2_req_t           rtl_l2_req_i,
    input logic              rtl_fill_ready_i,
    input logic              rtl_refill_valid_i,
    input refill_t           rtl_refill_i,
    input logic              rtl_inval_ready_i,

    // Outputs of the netlist, which the testbench sees
    output logic              req_valid_o,
    output fetch_req_t        req_o,
    output logic              flush_valid_o,
    output ftq_idx_t          flush_idx_o,
    output logic              redirect_ready_o,
    output logic              commit_ready_o,
    output logic       [31:0] apb_prdata_o,
    output logic              apb_pready_o,
    output logic              apb_pslverr_o,
    output logic              probe_valid_o,
    output vline_t            probe_o,
    output logic              miss_ready_o,
    output logic              l2_req_valid_o,
    output l2_req_t           l2_req_o,
    output logic              fill_ready_o,
    output logic              refill_valid_o,
    output refill_t           refill_o,
    output logic              inval_ready_o
);

  localparam int unsigned ReportLimit = 20;
  localparam int unsigned CompareWidth = $bits(refill_t);

  int unsigned mismatches = 0;

  dbp_top_netlist u_netlist (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .bpu_ifu_req_valid_o     (req_valid_o),
      .ifu_bpu_req_ready_i     (req_ready_i),
      .bpu_ifu_req_o           (req_o),
      .bpu_ifu_flush_valid_o   (flush_valid_o),
      .bpu_ifu_flush_idx_o     (flush_idx_o),
      .exu_bpu_redirect_valid_i(redirect_valid_i),
      .bpu_exu_redirect_ready_o(redirect_ready_o),
      .exu_bpu_redirect_i      (redirect_i),
      .rob_bpu_commit_valid_i  (commit_valid_i),
      .bpu_rob_commit_ready_o  (commit_ready_o),
      .rob_bpu_commit_i        (commit_i),
      .apb_psel_i              (apb_psel_i),
      .apb_penable_i           (apb_penable_i),
      .apb_pwrite_i            (apb_pwrite_i),
      .apb_paddr_i             (apb_paddr_i),
      .apb_pwdata_i            (apb_pwdata_i),
      .apb_prdata_o            (apb_prdata_o),
      .apb_pready_o            (apb_pready_o),
      .apb_pslverr_o           (apb_pslverr_o),
      .bpu_ic_probe_valid_o    (probe_valid_o),
      .ic_bpu_probe_ready_i    (probe_ready_i),
      .bpu_ic_probe_o          (probe_o),
      .ic_bpu_probe_rsp_valid_i(probe_rsp_valid_i),
      .ic_bpu_probe_rsp_i      (probe_rsp_i),
      .ic_bpu_miss_valid_i     (miss_valid_i),
      .bpu_ic_miss_ready_o     (miss_ready_o),
      .ic_bpu_miss_i           (miss_i),
      .bpu_l2_req_valid_o      (l2_req_valid_o),
      .l2_bpu_req_ready_i      (l2_req_ready_i),
      .bpu_l2_req_o            (l2_req_o),
      .l2_bpu_fill_valid_i     (fill_valid_i),
      .bpu_l2_fill_ready_o     (fill_ready_o),
      .l2_bpu_fill_i           (fill_i),
      .bpu_ic_refill_valid_o   (refill_valid_o),
      .ic_bpu_refill_ready_i   (refill_ready_i),
      .bpu_ic_refill_o         (refill_o),
      .ic_bpu_inval_valid_i    (inval_valid_i),
      .bpu_ic_inval_ready_o    (inval_ready_o)
  );

  // Report one output that differs, the first few in full
  task automatic differ(string name, logic [CompareWidth-1:0] netlist,
                        logic [CompareWidth-1:0] rtl);
    mismatches++;
    if (mismatches <= ReportLimit) begin
      $error("netlist %s is %0h, RTL %0h", name, netlist, rtl);
    end
  endtask

  // Compare every output once the rising edge and the new inputs have
  // settled. A payload counts only while its valid is high.
  always @(negedge clk_i) begin
    if (req_valid_o !== rtl_req_valid_i) begin
      differ("bpu_ifu_req_valid_o", req_valid_o, rtl_req_valid_i);
    end
    if (rtl_req_valid_i === 1'b1 && req_o !== rtl_req_i) begin
      differ("bpu_ifu_req_o", req_o, rtl_req_i);
    end
    if (flush_valid_o !== rtl_flush_valid_i) begin
      differ("bpu_ifu_flush_valid_o", flush_valid_o, rtl_flush_valid_i);
    end
    if (rtl_flush_valid_i === 1'b1 && flush_idx_o !== rtl_flush_idx_i) begin
      differ("bpu_ifu_flush_idx_o", flush_idx_o, rtl_flush_idx_i);
    end
    if (redirect_ready_o !== rtl_redirect_ready_i) begin
      differ("bpu_exu_redirect_ready_o", redirect_ready_o, rtl_redirect_ready_i);
    end
    if (commit_ready_o !== rtl_commit_ready_i) begin
      differ("bpu_rob_commit_ready_o", commit_ready_o, rtl_commit_ready_i);
    end
    if (apb_prdata_o !== rtl_apb_prdata_i) begin
      differ("apb_prdata_o", apb_prdata_o, rtl_apb_prdata_i);
    end
    if (apb_pready_o !== rtl_apb_pready_i) begin
      differ("apb_pready_o", apb_pready_o, rtl_apb_pready_i);
    end
    if (apb_pslverr_o !== rtl_apb_pslverr_i) begin
      differ("apb_pslverr_o", apb_pslverr_o, rtl_apb_pslverr_i);
    end

    // Compare the prefetch ports
    if (probe_valid_o !== rtl_probe_valid_i) begin
      differ("bpu_ic_probe_valid_o", probe_valid_o, rtl_probe_valid_i);
    end
    if (rtl_probe_valid_i === 1'b1 && probe_o !== rtl_probe_i) begin
      differ("bpu_ic_probe_o", probe_o, rtl_probe_i);
    end
    if (miss_ready_o !== rtl_miss_ready_i) begin
      differ("bpu_ic_miss_ready_o", miss_ready_o, rtl_miss_ready_i);
    end
    if (l2_req_valid_o !== rtl_l2_req_valid_i) begin
      differ("bpu_l2_req_valid_o", l2_req_valid_o, rtl_l2_req_valid_i);
    end
    if (rtl_l2_req_valid_i === 1'b1 && l2_req_o !== rtl_l2_req_i) begin
      differ("bpu_l2_req_o", l2_req_o, rtl_l2_req_i);
    end
    if (fill_ready_o !== rtl_fill_ready_i) begin
      differ("bpu_l2_fill_ready_o", fill_ready_o, rtl_fill_ready_i);
    end
    if (refill_valid_o !== rtl_refill_valid_i) begin
      differ("bpu_ic_refill_valid_o", refill_valid_o, rtl_refill_valid_i);
    end
    if (rtl_refill_valid_i === 1'b1 && refill_o !== rtl_refill_i) begin
      differ("bpu_ic_refill_o", refill_o, rtl_refill_i);
    end
    if (inval_ready_o !== rtl_inval_ready_i) begin
      differ("bpu_ic_inval_ready_o", inval_ready_o, rtl_inval_ready_i);
    end
  end

  final begin
    $display("netlist: %0d output mismatches with the RTL", mismatches);
  end

endmodule
