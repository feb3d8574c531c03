// Sequencer programs and steps

package lnd_dmc_seq_pkg;

  // Programs the sequencer runs, each a run of steps in the step table
  typedef enum logic [3:0] {
    ProgInit = 4'd0,
    ProgReinit = 4'd1,
    ProgPdEntry = 4'd2,
    ProgPdExit = 4'd3,
    ProgSrEntry = 4'd4,
    ProgSrExit = 4'd5,
    ProgSwitch = 4'd6,
    ProgCtrlupd = 4'd7,
    ProgRecover = 4'd8
  } seq_prog_t;

  // How a program ends
  typedef enum logic [3:0] {
    EndNormal = 4'd0,
    EndPowerDown = 4'd1,
    EndSelfRefresh = 4'd2,
    EndInit = 4'd3,
    EndInitFail = 4'd4,
    EndSwitch = 4'd5,
    EndAbandon = 4'd6
  } seq_end_t;

  // Step kinds
  //   Drain: schedulers held long enough, data bus idle, no maintenance request open
  //   RefPay: REF all banks on every channel whose debt is above the step's limit, until none is
  //   FcWait: the FC time started by MR13 FSP-OP has passed
  typedef enum logic [3:0] {
    StepDrain = 4'd0,
    StepCmd = 4'd1,
    StepRefPay = 4'd2,
    StepWait = 4'd3,
    StepFcWait = 4'd4,
    StepHandshake = 4'd5,
    StepResetLow = 4'd6,
    StepResetHigh = 4'd7,
    StepCtrlupd = 4'd8,
    StepRecover = 4'd9,
    StepEnd = 4'd10
  } step_kind_t;

  // Mode-register operands of an MRW step; cur is the FSP-OP in use
  //   Mr13Hold: FSP-OP and FSP-WR cur, VRCG 0
  //   Mr13WrNext: FSP-OP cur, FSP-WR the other point, VRCG 1
  //   Mr13OpNext: FSP-OP and FSP-WR the other point, VRCG 1
  //   Mr13HoldVrcg: FSP-OP and FSP-WR cur, VRCG 1
  typedef enum logic [3:0] {
    MrNone = 4'd0,
    Mr13Hold = 4'd1,
    Mr13WrNext = 4'd2,
    Mr13OpNext = 4'd3,
    MrSet1 = 4'd4,
    MrSet2 = 4'd5,
    MrSet3 = 4'd6,
    MrSet11 = 4'd7,
    MrSet12 = 4'd8,
    MrSet14 = 4'd9,
    MrSet22 = 4'd10,
    Mr13HoldVrcg = 4'd11
  } mr_sel_t;

  // Wait lengths
  typedef enum logic [3:0] {
    WaitXp = 4'd0,
    WaitXsr = 4'd1,
    WaitZqcal = 4'd2,
    WaitZqlat = 4'd3,
    WaitFc = 4'd4,
    WaitReset = 4'd5,
    WaitCke = 4'd6,
    WaitSettle = 4'd7
  } wait_sel_t;

  // Argument of a pay-down step, and the highest debt an update may begin with
  localparam logic [3:0] PayToZero = 4'd0;
  localparam logic [3:0] PayToUpdate = 4'd1;
  localparam logic signed [7:0] DebtUpdateLimit = 8'sd23;

  // Argument of a recover step
  localparam logic [3:0] RecoverAlways = 4'd1;
  localparam logic [3:0] RecoverIfStopped = 4'd0;

  // One step: kind, command and an argument read by kind
  typedef struct packed {
    step_kind_t kind;
    lnd_dmc_pkg::cmd_kind_t cmd;
    logic [3:0] arg;
  } step_t;

  localparam int PcWidth = 7;
  typedef logic [PcWidth-1:0] pc_t;

  // First step of each program
  localparam pc_t PcReinit = 7'd0;
  localparam pc_t PcInit = 7'd4;
  localparam pc_t PcPdEntry = 7'd24;
  localparam pc_t PcPdExit = 7'd27;
  localparam pc_t PcSrEntry = 7'd29;
  localparam pc_t PcSrExit = 7'd34;
  localparam pc_t PcSwitch = 7'd43;
  localparam pc_t PcAbandon = 7'd66;
  localparam pc_t PcCtrlupd = 7'd71;
  localparam pc_t PcRecover = 7'd76;

endpackage
