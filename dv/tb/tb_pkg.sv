package tb_pkg;

  localparam logic [31:0] TcmBase = 32'h0000_0000;
  localparam int unsigned TcmBytes = 32'h0004_0000;
  localparam logic [31:0] L2Base = 32'h1000_0000;
  localparam int unsigned L2Bytes = 32'h0010_0000;
  localparam int unsigned L2LineBytes = 64;
  localparam int unsigned L2Lines = L2Bytes / L2LineBytes;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned ImemBytes = 32'h0001_0000;

  // lock hold from lock-read to write-unlock, in cycles between the requests
  localparam int unsigned LockHold = 4;

  typedef enum int {
    TGT_NONE,
    TGT_TCM,
    TGT_L2
  } target_e;

  int unsigned error_count = 0;
  string first_error = "";

  function automatic void tb_error(string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    $display("TB ERROR %s", msg);
  endfunction

  // uniform in [low, high]
  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // wake one cycle after the request, with the response, or later
  function automatic int unsigned wake_delay();
    int unsigned roll = $urandom % 4;
    case (roll)
      0: return 1;
      1: return 2;
      default: return pick(3, 24);
    endcase
  endfunction

endpackage
