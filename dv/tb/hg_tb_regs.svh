localparam bit [15:0] RegId = 16'h0000;
localparam bit [15:0] RegStatus = 16'h0004;
localparam bit [15:0] RegControl = 16'h0008;
localparam bit [15:0] RegFreeCellsMin = 16'h000c;
localparam bit [15:0] RegIrqStatus = 16'h0010;
localparam bit [15:0] RegIrqEnable = 16'h0014;
localparam bit [15:0] RegFreeCells = 16'h0018;
localparam bit [15:0] RegLostCells = 16'h001c;
localparam bit [15:0] RegCycleLen = 16'h0020;
localparam bit [15:0] RegIncrementFrac = 16'h0024;
localparam bit [15:0] RegIncrementNs = 16'h0028;
localparam bit [15:0] RegTimeSetLo = 16'h0030;
localparam bit [15:0] RegTimeSetHi = 16'h0034;
localparam bit [15:0] RegTimeNsLo = 16'h0040;
localparam bit [15:0] RegTimeNsHi = 16'h0044;
localparam bit [15:0] RegTimeFrac = 16'h0048;
localparam bit [15:0] RegTimeCycleNum = 16'h004c;
localparam bit [15:0] RegTimeCycleNs = 16'h0050;
localparam bit [15:0] RegTimeContLo = 16'h0054;
localparam bit [15:0] RegTimeContHi = 16'h0058;
localparam bit [15:0] RegEccInject = 16'h0060;
localparam bit [15:0] RegEccClear = 16'h0064;
localparam bit [15:0] RegTblCommand = 16'h0800;
localparam bit [15:0] RegTblStatus = 16'h0804;
localparam bit [15:0] RegTblMacLo = 16'h0808;
localparam bit [15:0] RegTblMacHi = 16'h080c;
localparam bit [15:0] RegTblVid = 16'h0810;
localparam bit [15:0] RegTblStream = 16'h0814;
localparam bit [15:0] RegTblRecCtrl = 16'h0820;
localparam bit [15:0] RegTblRecMaxLen = 16'h0824;
localparam bit [15:0] RegTblRecWindowOpen = 16'h0828;
localparam bit [15:0] RegTblRecWindowClose = 16'h082c;
localparam bit [15:0] RegTblRecRcInterval = 16'h0830;
localparam bit [15:0] RegTblRecRcJitter = 16'h0834;
localparam bit [15:0] RegTblResCtrl = 16'h0840;
localparam bit [15:0] RegCntSelect = 16'h0900;
localparam bit [15:0] RegCntStatus = 16'h0904;
localparam bit [15:0] RegCntFramesLo = 16'h0910;
localparam bit [15:0] RegCntFramesHi = 16'h0914;
localparam bit [15:0] RegCntBytesLo = 16'h0918;
localparam bit [15:0] RegCntBytesHi = 16'h091c;
localparam bit [15:0] RegCntDropsLo = 16'h0920;
localparam bit [15:0] RegCntDropsHi = 16'h0924;

localparam bit [31:0] IdValue = 32'h4847_5445;

function automatic bit [15:0] reg_default_vid(int port);
  return 16'h0100 + 16'(16 * port);
endfunction

function automatic bit [15:0] reg_drr_quantum(int port);
  return 16'h0104 + 16'(16 * port);
endfunction

function automatic bit [15:0] reg_arrival_lo(int port);
  return 16'h0108 + 16'(16 * port);
endfunction

function automatic bit [15:0] reg_be_rate(int bank, int port);
  return 16'h0200 + 16'(256 * bank + 8 * port);
endfunction

function automatic bit [15:0] reg_be_burst(int bank, int port);
  return 16'h0204 + 16'(256 * bank + 8 * port);
endfunction

function automatic bit [15:0] reg_share(int port, int class_code);
  return 16'h0400 + 16'(64 * port + 4 * class_code);
endfunction

function automatic bit [15:0] reg_ecc(int ram, int word);
  return 16'h0700 + 16'(32 * ram + 4 * word);
endfunction

typedef enum int {
  TblInsert = 0,
  TblDelete = 1,
  TblLookup = 2,
  TblStreamWrite = 3,
  TblStreamRead = 4
} hg_tbl_op_e;

typedef enum int {
  TblOk = 0,
  TblFull = 1,
  TblExists = 2,
  TblNotFound = 3,
  TblLocked = 4
} hg_tbl_code_e;

typedef enum int {
  ReasonForwarded = 0,
  ReasonFcs = 1,
  ReasonRunt = 2,
  ReasonOversize = 3,
  ReasonCode = 4,
  ReasonTruncated = 5,
  ReasonMiss = 6,
  ReasonStreamInvalid = 7,
  ReasonTtWindow = 8,
  ReasonTtLength = 9,
  ReasonTtUnsync = 10,
  ReasonTtSlotFull = 11,
  ReasonRcPoliced = 12,
  ReasonBeRate = 13,
  ReasonBuffer = 14,
  ReasonRxDropped = 15
} hg_reason_e;

typedef enum int {
  KindSent = 0,
  KindEccAbort = 1,
  KindTtLate = 2,
  KindResetDrop = 3,
  KindLateLaunch = 4,
  KindQueueDiscard = 5,
  KindScrubbed = 6,
  KindGapDrop = 7,
  KindTtEmpty = 8,
  KindUnderrun = 9,
  KindSyncLate = 10
} hg_egress_kind_e;

localparam int EgressKinds = 16;

localparam int ClassRc0 = 6;
localparam int ClassRc1 = 7;
localparam int ClassTt = 8;
localparam int HostPort = 8;
localparam int AllPorts = 9;
localparam int Streams = 4096;
localparam int BufferCells = 8192;

typedef struct {
  bit          valid;
  int unsigned class_code;
  bit [8:0]    port_mask;
  bit          pcp_rewrite;
  bit [2:0]    pcp;
  int unsigned max_len;
  int unsigned window_open;
  int unsigned window_close;
  int unsigned rc_interval;
  int unsigned rc_jitter;
} hg_stream_rec_t;

typedef struct {
  longint unsigned frames;
  longint unsigned bytes;
  longint unsigned drops;
} hg_counter_t;
