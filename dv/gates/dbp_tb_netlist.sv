// Netlist beside the RTL top

module dbp_tb_netlist
  import dbp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Inputs shared with the RTL
    input logic             req_ready_i,
    input logic             redirect_valid_i,
    input redirect_t        redirect_i,
    input logic             commit_valid_i,
    input commit_t          commit_i,
    input logic             apb_psel_i,
    input logic             apb_penable_i,
    input logic             apb_pwrite_i,
    input logic      [11:0] apb_paddr_i,
    input logic      [31:0] apb_pwdata_i,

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

    // Outputs of the netlist, which the testbench sees
    output logic              req_valid_o,
    output fetch_req_t        req_o,
    output logic              flush_valid_o,
    output ftq_idx_t          flush_idx_o,
    output logic              redirect_ready_o,
    output logic              commit_ready_o,
    output logic       [31:0] apb_prdata_o,
    output logic              apb_pready_o,
    output logic              apb_pslverr_o
);

  localparam int unsigned ReportLimit = 20;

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
      .apb_pslverr_o           (apb_pslverr_o)
  );

  // Report one output that differs, the first few in full
  task automatic differ(string name, logic [127:0] netlist, logic [127:0] rtl);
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
  end

  final begin
    $display("netlist: %0d output mismatches with the RTL", mismatches);
  end

endmodule
