module tb_imem
  import eel_pkg::*;
  import tb_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  imem_req_t req_i,
    output imem_rsp_t rsp_o
);

  localparam int unsigned ImemWords = ImemBytes / 4;

  logic [31:0] words[ImemWords];

  int unsigned retry_pct = 0;
  logic [MaxThreads-1:0] inject_mask = '1;

  // one line that gets its own retry rate, for every thread
  logic [31:0] line_addr = '1;
  int unsigned line_pct = 0;

  int unsigned stat_requests;
  int unsigned stat_retries;
  int unsigned stat_errors;
  int unsigned stat_line_retries;

  imem_rsp_t stage_q;

  task automatic load(string path);
    for (int unsigned i = 0; i < ImemWords; i++) words[i] = 32'h0;
    $readmemh(path, words);
  endtask

  function automatic imem_rsp_t serve(imem_req_t req);
    imem_rsp_t rsp;
    rsp.valid = 1'b1;
    rsp.data  = {$urandom, $urandom, $urandom, $urandom};
    stat_requests++;
    if (req.addr >= ImemBytes) begin
      rsp.code = RSP_ERROR;
      stat_errors++;
    end else if (req.addr == line_addr && chance(line_pct)) begin
      rsp.code = RSP_RETRY;
      stat_retries++;
      stat_line_retries++;
    end else if (inject_mask[req.tid] && chance(retry_pct)) begin
      rsp.code = RSP_RETRY;
      stat_retries++;
    end else begin
      rsp.code = RSP_OK;
      for (int unsigned i = 0; i < LineBytes / 4; i++) begin
        rsp.data[32*i+:32] = words[req.addr[15:2]+14'(i)];
      end
    end
    return rsp;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      rsp_o   <= '0;
      stat_requests = 0;
      stat_retries  = 0;
      stat_errors   = 0;
      stat_line_retries = 0;
    end else begin
      stage_q <= req_i.valid ? serve(req_i) : '0;
      rsp_o   <= stage_q;
    end
  end

endmodule
