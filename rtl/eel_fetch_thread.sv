module eel_fetch_thread
  import eel_pkg::*;
#(
    parameter int unsigned LINE_SLOTS = 4,
    localparam int unsigned SlotW = $clog2(LINE_SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              redirect_valid_i,
    input logic [31:2]       redirect_pc_i,
    input logic [ 1:0][31:0] redirect_sa_i,
    input logic [ 1:0][31:0] redirect_lc_i,
    input logic              loop_upd_valid_i,
    input logic              loop_upd_level_i,
    input logic [31:0]       loop_upd_sa_i,
    input logic [31:0]       loop_upd_lc_i,
    input logic              fetch_en_i,

    output logic                  req_want_o,
    output logic      [     31:0] req_addr_o,
    output logic      [SlotW-1:0] req_slot_o,
    input  logic                  req_grant_i,
    input  logic                  rsp_valid_i,
    input  logic      [SlotW-1:0] rsp_slot_i,
    input  rsp_code_e             rsp_code_i,
    input  logic      [LineW-1:0] rsp_data_i,
    output logic                  flush_o,

    input  logic                      credit_i,
    output logic                      ready_o,
    input  logic                      take_i,
    output logic [NumSlots-1:0][31:0] words_o,
    output logic [         2:0]       nwords_o,
    output logic                      bad_parse_o,
    output logic                      fetch_err_o,
    output logic [        31:0]       pc_o,
    output logic [         1:0]       next_low_o,
    output logic [         1:0]       loop_end_o,
    output logic [         1:0]       loop_back_o
);

  `include "eel_assert.svh"

  localparam int unsigned LineAddrW = 28;
  localparam int unsigned WordsPerLine = 4;
  localparam int unsigned PendW = 4;

  typedef enum logic [1:0] {
    SL_NEED = 2'd0,
    SL_PEND = 2'd1,
    SL_FULL = 2'd2
  } slot_state_e;

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [SlotW-1:0] slot_idx_t;

  // line window, slot hd_q holds line base_q
  slot_state_e [LINE_SLOTS-1:0]            slot_st_q;
  logic        [LINE_SLOTS-1:0]            slot_err_q;
  logic        [LINE_SLOTS-1:0][LineW-1:0] slot_data_q;
  slot_idx_t                               hd_q;
  line_addr_t                              base_q;
  logic                                    rel_q;
  logic        [          31:0]            dpc_q;

  // speculative loop registers
  logic        [           1:0][     31:0] sa_q;
  logic        [           1:0][     31:0] lc_q;
  logic        [           1:0][PendW-1:0] pend_q;
  logic        [           1:0][PendW-1:0] ign_q;

  // loop-start buffer, the two lines from lsb_line_q
  logic        [           1:0]            lsb_v_q;
  logic        [           1:0][LineW-1:0] lsb_data_q;
  line_addr_t                              lsb_line_q;
  logic        [           1:0]            cap_q;
  slot_idx_t                               cap_slot_q;

  // line of the last predicted back edge
  logic                                    end_v_q;
  logic                                    end_lvl_q;
  line_addr_t                              end_line_q;
  line_addr_t                              end_dist;
  logic                                    stop_on;

  // While the thread loops, no line past the loop-end line is requested, so the
  // port carries only lines that will be decoded.
  assign end_dist = end_line_q - base_q;
  assign stop_on  = end_v_q && lc_q[end_lvl_q] > 32'd1 && pend_q[end_lvl_q] == '0;

  // fetch request
  slot_idx_t req_dist;

  always_comb begin
    req_want_o = 1'b0;
    req_dist   = '0;
    for (int k = LINE_SLOTS - 1; k >= 0; k--) begin
      if (slot_st_q[hd_q+slot_idx_t'(k)] == SL_NEED && !(stop_on && end_dist < line_addr_t'(k))) begin
        req_want_o = fetch_en_i;
        req_dist   = slot_idx_t'(k);
      end
    end
  end

  assign req_slot_o = hd_q + req_dist;
  assign req_addr_o = {base_q + line_addr_t'(req_dist), 4'd0};

  // packet at the decode position
  slot_idx_t                            idx0;
  slot_idx_t                            idx1;
  logic      [2*WordsPerLine-1:0][31:0] view;
  logic      [      NumSlots-1:0][31:0] word;
  logic      [      NumSlots-1:0]       word_ok;
  logic      [      NumSlots-1:0]       word_err;
  logic      [               2:0]       nwords;
  logic                                 complete;
  logic      [               1:0]       last_parse;
  logic      [               1:0]       last_marks;
  logic      [               1:0]       last_sub_marks;
  logic                                 last_err;
  logic                                 duplex;
  logic      [               1:0]       marks;
  logic                                 fetch_err;
  logic                                 bad_parse;
  logic                                 parse_fault;
  logic      [              31:0]       seq_pc;
  logic                                 crossing;

  assign idx0 = hd_q + slot_idx_t'(rel_q);
  assign idx1 = idx0 + slot_idx_t'(1);
  assign view = {slot_data_q[idx1], slot_data_q[idx0]};

  // word i of the packet is one of the four view words from i on
  logic [NumSlots-1:0][WordsPerLine-1:0][31:0] view_from;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      for (int j = 0; j < WordsPerLine; j++) begin
        view_from[i][j] = view[i+j];
      end
    end
  end

  always_comb begin
    logic wrap;
    logic found;
    nwords = 3'd4;
    found  = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      wrap = 32'(dpc_q[3:2]) + i >= WordsPerLine;
      word[i] = view_from[i][dpc_q[3:2]];
      word_ok[i] = wrap ? (slot_st_q[idx1] == SL_FULL) : (slot_st_q[idx0] == SL_FULL);
      word_err[i] = wrap ? slot_err_q[idx1] : slot_err_q[idx0];
      if (!found && (word_err[i] || word[i][31:30] == 2'b10 || word[i][31:30] == 2'b00)) begin
        nwords = 3'(i + 1);
        found  = 1'b1;
      end
    end

    complete = 1'b1;
    fetch_err = 1'b0;
    parse_fault = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      if (3'(i) < nwords) begin
        complete    = complete & word_ok[i];
        fetch_err   = fetch_err | word_err[i];
        parse_fault = parse_fault | (!word_err[i] && word[i][31:30] == 2'b11);
      end
    end
  end

  assign last_parse = word[2'(nwords-3'd1)][31:30];
  assign last_marks = word[2'(nwords-3'd1)][29:28];
  assign last_sub_marks = word[2'(nwords-3'd1)][15:14];
  assign last_err = word_err[2'(nwords-3'd1)];
  assign duplex = !last_err && last_parse == 2'b00;
  assign marks = last_err ? 2'b00 : duplex ? last_sub_marks : last_marks;
  assign bad_parse = parse_fault || (!last_err && nwords == 3'd4 && last_parse == 2'b01);
  assign seq_pc = dpc_q + {27'd0, nwords, 2'b00};
  assign crossing = seq_pc[31:4] != dpc_q[31:4];

  // loop writers, from the first flow word of the packet
  logic        setup_imm;
  logic        setup_lvl;
  logic [31:0] setup_sa;
  logic [31:0] setup_lc;
  logic        writer;
  logic        writer_lvl;

  always_comb begin
    logic found;
    found = 1'b0;
    setup_imm = 1'b0;
    setup_lvl = 1'b0;
    setup_sa = '0;
    setup_lc = '0;
    writer = 1'b0;
    writer_lvl = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      if (!found && 3'(i) < nwords && !word_err[i] && word[i][31:30] != 2'b00 &&
          word[i][27:26] == 2'b10) begin
        found = 1'b1;
        if (word[i][25:22] == FL_LOOP) begin
          setup_lvl = word[i][21];
          writer_lvl = word[i][21];
          setup_imm = !word[i][20];
          writer = word[i][20];
          setup_sa = dpc_q + {{20{word[i][19]}}, word[i][19:10], 2'b00};
          setup_lc = {22'd0, word[i][9:0]};
        end else if (word[i][25:22] == FL_TFRCR && word[i][21:19] == 3'd0) begin
          writer = 1'b1;
          writer_lvl = word[i][18];
        end
      end
    end
  end

  // loop-end prediction
  logic              hold;
  logic [ 1:0]       back;
  logic [ 1:0][31:0] lc_next;
  logic [31:0]       next_pc;

  assign hold = (marks[0] && pend_q[0] != '0) || (marks[1] && pend_q[1] != '0);
  assign back[0] = marks[0] && lc_q[0] > 32'd1;
  assign back[1] = !back[0] && marks[1] && lc_q[1] > 32'd1;
  assign lc_next[0] = !marks[0] ? lc_q[0] : back[0] ? lc_q[0] - 32'd1 : 32'd0;
  assign lc_next[1] = !(marks[1] && !back[0]) ? lc_q[1] : back[1] ? lc_q[1] - 32'd1 : 32'd0;
  assign next_pc = back[0] ? sa_q[0] : back[1] ? sa_q[1] : seq_pc;

  assign ready_o = complete && !hold && credit_i && !redirect_valid_i;

  assign words_o = word;
  assign nwords_o = nwords;
  assign bad_parse_o = bad_parse;
  assign fetch_err_o = fetch_err;
  assign pc_o = dpc_q;
  assign next_low_o = next_pc[1:0];
  assign loop_end_o = marks;
  assign loop_back_o = back;

  // window movement after a packet is taken
  line_addr_t target_line;
  logic       target_in_window;
  logic       keep_body;
  logic       loop_flush;
  logic       advance1;
  logic       advance2;
  logic       rel_next;

  assign target_line = next_pc[31:4];
  assign target_in_window = (target_line == base_q) || (target_line == base_q + line_addr_t'(1));
  // hold on to the first line of a running loop 0 body, so that a body of up to two lines
  // goes back to its start without a fetch
  assign keep_body = (base_q == sa_q[0][31:4]) && lc_q[0] > 32'd1 && pend_q[0] == '0;

  // back edge served from the loop-start buffer
  logic [1:0] lsb_hit_level;
  logic       lsb_hit;
  logic       reload;

  assign lsb_hit_level[0] = lsb_v_q[0] && lsb_line_q == sa_q[0][31:4];
  assign lsb_hit_level[1] = lsb_v_q[0] && lsb_line_q == sa_q[1][31:4];
  assign lsb_hit = back[0] ? lsb_hit_level[0] : lsb_hit_level[1];
  assign reload = loop_flush && lsb_hit;

  // line of the last word of the packet
  logic       last_cross;
  line_addr_t last_line;

  assign last_cross = {1'b0, dpc_q[3:2]} + nwords > 3'd4;
  assign last_line  = dpc_q[31:4] + line_addr_t'(last_cross);

  always_comb begin
    loop_flush = 1'b0;
    advance1   = 1'b0;
    advance2   = 1'b0;
    rel_next   = rel_q;
    if (take_i) begin
      if (back != 2'b00) begin
        if (target_in_window) rel_next = (target_line != base_q);
        else loop_flush = 1'b1;
      end else if (crossing) begin
        if (rel_q) begin
          advance2 = 1'b1;
          rel_next = 1'b0;
        end else if (keep_body) begin
          rel_next = 1'b1;
        end else begin
          advance1 = 1'b1;
        end
      end
    end
  end

  assign flush_o = redirect_valid_i || loop_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_st_q <= {LINE_SLOTS{SL_NEED}};
      slot_err_q <= '0;
      slot_data_q <= '0;
      hd_q <= '0;
      base_q <= '0;
      rel_q <= 1'b0;
      dpc_q <= '0;
    end else if (flush_o) begin
      slot_st_q <= {LINE_SLOTS{SL_NEED}};
      slot_err_q <= '0;
      rel_q <= 1'b0;
      if (redirect_valid_i) begin
        base_q <= redirect_pc_i[31:4];
        dpc_q  <= {redirect_pc_i, 2'b00};
      end else begin
        base_q <= target_line;
        dpc_q  <= {next_pc[31:2], 2'b00};
      end
      if (reload) begin
        slot_st_q[hd_q]   <= SL_FULL;
        slot_data_q[hd_q] <= lsb_data_q[0];
        if (lsb_v_q[1]) begin
          slot_st_q[hd_q+slot_idx_t'(1)]   <= SL_FULL;
          slot_data_q[hd_q+slot_idx_t'(1)] <= lsb_data_q[1];
        end
      end
    end else begin
      if (req_grant_i) slot_st_q[req_slot_o] <= SL_PEND;

      if (rsp_valid_i) begin
        slot_st_q[rsp_slot_i]   <= (rsp_code_i == RSP_RETRY) ? SL_NEED : SL_FULL;
        slot_err_q[rsp_slot_i]  <= (rsp_code_i == RSP_ERROR);
        slot_data_q[rsp_slot_i] <= rsp_data_i;
      end

      if (take_i) begin
        dpc_q <= {next_pc[31:2], 2'b00};
        rel_q <= rel_next;
      end

      if (advance1 || advance2) begin
        slot_st_q[hd_q]  <= SL_NEED;
        slot_err_q[hd_q] <= 1'b0;
      end
      if (advance2) begin
        slot_st_q[hd_q+slot_idx_t'(1)]  <= SL_NEED;
        slot_err_q[hd_q+slot_idx_t'(1)] <= 1'b0;
      end
      if (advance1) begin
        hd_q   <= hd_q + slot_idx_t'(1);
        base_q <= base_q + line_addr_t'(1);
      end
      if (advance2) begin
        hd_q   <= hd_q + slot_idx_t'(2);
        base_q <= base_q + line_addr_t'(2);
      end
    end
  end

  // loop-start buffer fill
  // The first back edge to a new start line refetches it and copies the two
  // lines from their window slots as they arrive. The buffer is dropped while
  // the thread is halted, which is the only time its code may be replaced.
  logic free0;
  logic free1;

  assign free0 = advance1 || advance2;
  assign free1 = advance2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsb_v_q    <= '0;
      lsb_data_q <= '0;
      lsb_line_q <= '0;
      cap_q      <= '0;
      cap_slot_q <= '0;
    end else if (!fetch_en_i || redirect_valid_i) begin
      cap_q <= '0;
      if (!fetch_en_i) lsb_v_q <= '0;
    end else if (loop_flush) begin
      cap_slot_q <= hd_q;
      if (reload) begin
        cap_q <= {!lsb_v_q[1], 1'b0};
      end else begin
        lsb_v_q    <= '0;
        lsb_line_q <= target_line;
        cap_q      <= 2'b11;
      end
    end else begin
      for (int j = 0; j < 2; j++) begin
        slot_idx_t slot;
        slot = cap_slot_q + slot_idx_t'(j);
        if (cap_q[j] && rsp_valid_i && rsp_slot_i == slot && rsp_code_i != RSP_RETRY) begin
          cap_q[j] <= 1'b0;
          if (rsp_code_i == RSP_OK) begin
            lsb_v_q[j]    <= 1'b1;
            lsb_data_q[j] <= rsp_data_i;
          end
        end
        if ((free0 && slot == hd_q) || (free1 && slot == hd_q + slot_idx_t'(1))) begin
          cap_q[j] <= 1'b0;
        end
      end
    end
  end

  // loop-end line
  // Code that runs on past the recorded line while the count says it loops (a
  // start address behind the loop end) would wait forever on a line that is
  // never requested, so the record is dropped when a packet there needs it.
  logic [1:0] lvl_written;
  logic       stop_starve;

  assign stop_starve = stop_on && end_dist == line_addr_t'(rel_q) && slot_st_q[idx0] == SL_FULL &&
                       !complete;

  assign lvl_written[0] = take_i && ((writer && !writer_lvl) || (setup_imm && !setup_lvl));
  assign lvl_written[1] = take_i && ((writer && writer_lvl) || (setup_imm && setup_lvl));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_v_q    <= 1'b0;
      end_lvl_q  <= 1'b0;
      end_line_q <= '0;
    end else if (redirect_valid_i || stop_starve) begin
      end_v_q <= 1'b0;
    end else if (take_i && back != 2'b00) begin
      end_v_q    <= !lvl_written[back[1]];
      end_lvl_q  <= back[1];
      end_line_q <= last_line;
    end else if (lvl_written[end_lvl_q]) begin
      end_v_q <= 1'b0;
    end
  end

  // loop register copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa_q   <= '0;
      lc_q   <= '0;
      pend_q <= '0;
      ign_q  <= '0;
    end else if (redirect_valid_i) begin
      sa_q   <= redirect_sa_i;
      lc_q   <= redirect_lc_i;
      pend_q <= '0;
      ign_q  <= '0;
    end else begin
      for (int n = 0; n < 2; n++) begin
        logic dec;
        logic inc;
        logic imm;
        dec = loop_upd_valid_i && loop_upd_level_i == 1'(n);
        inc = take_i && writer && writer_lvl == 1'(n);
        imm = take_i && setup_imm && setup_lvl == 1'(n);
        pend_q[n] <= pend_q[n] - PendW'(dec) + PendW'(inc);

        // an immediate setup overrides every older setup still on its way from E2
        if (imm) ign_q[n] <= pend_q[n] - PendW'(dec);
        else if (dec && ign_q[n] != '0) ign_q[n] <= ign_q[n] - PendW'(1);

        if (imm) begin
          sa_q[n] <= setup_sa;
          lc_q[n] <= setup_lc;
        end else if (dec && ign_q[n] == '0) begin
          sa_q[n] <= loop_upd_sa_i;
          lc_q[n] <= loop_upd_lc_i;
        end else if (take_i) begin
          lc_q[n] <= lc_next[n];
        end
      end
    end
  end

  `EEL_ASSERT(FtTakeReady, take_i |-> ready_o)
  `EEL_ASSERT(FtGrantWant, req_grant_i |-> req_want_o)
  `EEL_ASSERT(FtRspPending, rsp_valid_i && !flush_o |-> slot_st_q[rsp_slot_i] == SL_PEND)
  `EEL_ASSERT(FtUpdPending,
              loop_upd_valid_i && !redirect_valid_i |-> pend_q[loop_upd_level_i] != '0)
  `EEL_ASSERT(FtPendLimit, (pend_q[0] != '1) && (pend_q[1] != '1))
  `EEL_ASSERT(FtIgnBound, (ign_q[0] <= pend_q[0]) && (ign_q[1] <= pend_q[1]))
  `EEL_ASSERT(FtDecodeLine, dpc_q[31:4] == base_q + line_addr_t'(rel_q))
  `EEL_ASSERT(FtAdvanceFull, advance1 || advance2 |-> slot_st_q[hd_q] == SL_FULL)
  `EEL_ASSERT(FtReloadFull, reload |-> lsb_v_q[0] && !redirect_valid_i)
  `EEL_ASSERT(FtStopRelease, stop_starve |=> !stop_on)
  `EEL_ASSERT_KNOWN(FtReadyKnown, ready_o)

endmodule
