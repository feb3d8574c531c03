// APB bridge mutant d07 miter

module lnd_d07_miter
  import lnd_dmc_pkg::*;
(
    input logic                    aclk,
    input logic                    rst_n,
    input logic                    core_up,
    input logic                    core_in_reset,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic                    apb_regs_req_busy,
    input logic                    regs_apb_rsp_valid,
    input logic [  ApbDataWidth:0] regs_apb_rsp
);

  // Collect the outputs of one bridge
  typedef struct packed {
    logic [ApbDataWidth-1:0]            prdata;
    logic                               pready;
    logic                               pslverr;
    logic                               req_valid;
    logic [ApbAddrWidth+ApbDataWidth:0] req;
    logic [8:0]                         window_base;
    logic                               row17;
    logic                               cfg_valid;
  } seen_t;

  // Name the access state of the bridge
  localparam logic [1:0] BridgeAccess = 2'd1;

  seen_t original;
  seen_t mutant;

  // Start in reset, then leave the reset free
  logic  started_q = 1'b0;
  always_ff @(posedge aclk) started_q <= 1'b1;
  always_comb assume (started_q || !rst_n);

  // Run the shipped bridge and its mutant on the same inputs
  lnd_dmc_apb u_original (
      .aclk                (aclk),
      .rst_n               (rst_n),
      .core_up             (core_up),
      .core_in_reset       (core_in_reset),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (original.prdata),
      .pready              (original.pready),
      .pslverr             (original.pslverr),
      .apb_regs_req_valid  (original.req_valid),
      .apb_regs_req        (original.req),
      .apb_regs_req_busy   (apb_regs_req_busy),
      .regs_apb_rsp_valid  (regs_apb_rsp_valid),
      .regs_apb_rsp        (regs_apb_rsp),
      .apb_port_window_base(original.window_base),
      .apb_port_row17      (original.row17),
      .apb_port_cfg_valid  (original.cfg_valid)
  );

  lnd_dmc_apb_d07 u_mutant (
      .aclk                (aclk),
      .rst_n               (rst_n),
      .core_up             (core_up),
      .core_in_reset       (core_in_reset),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (mutant.prdata),
      .pready              (mutant.pready),
      .pslverr             (mutant.pslverr),
      .apb_regs_req_valid  (mutant.req_valid),
      .apb_regs_req        (mutant.req),
      .apb_regs_req_busy   (apb_regs_req_busy),
      .regs_apb_rsp_valid  (regs_apb_rsp_valid),
      .regs_apb_rsp        (regs_apb_rsp),
      .apb_port_window_base(mutant.window_base),
      .apb_port_row17      (mutant.row17),
      .apb_port_cfg_valid  (mutant.cfg_valid)
  );

  // Compare what the two bridges show
  always_comb assert (original == mutant);

  // Match every other flop of the two bridges, which makes the proof inductive. The CONFIG write
  // flags may differ outside the access state, because every entry to it loads both.
  always_comb begin
    assert (u_original.state_q == u_mutant.state_q);
    assert (u_original.prdata_q == u_mutant.prdata_q);
    assert (u_original.pslverr_q == u_mutant.pslverr_q);
    assert (u_original.window_base_q == u_mutant.window_base_q);
    assert (u_original.row17_q == u_mutant.row17_q);
    assert (u_original.cfg_valid_q == u_mutant.cfg_valid_q);
    assert (u_original.state_q != BridgeAccess ||
            u_original.config_write_q == u_mutant.config_write_q);
  end

endmodule
