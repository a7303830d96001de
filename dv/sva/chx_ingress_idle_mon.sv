// Stage I issue-slot monitor: counts why a cycle carried no new request

`include "chx_defines.vh"

module chx_ingress_idle_mon #(
    parameter SET_W     = `CHX_SET_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sweep_done,
    input logic                   s_req_valid,
    input logic                   iss_valid,
    input logic [`CHX_PASS_W-1:0] iss_kind,
    input logic [  REQ_DEPTH-1:0] head,
    input logic                   rpl_valid,
    input logic [ `CHX_REQ_W-1:0] rpl_req,
    input logic                   retry_go,
    input logic                   snp_room,
    input logic                   snp_age_hold,
    input logic                   rd_room,
    input logic                   rd_age_hold,
    input logic [  REQ_DEPTH-1:0] path_ok,
    input logic [  REQ_DEPTH-1:0] admit,
    input logic [  REQ_DEPTH-1:0] needs_snoop,
    input logic [  REQ_DEPTH-1:0] needs_read
);

  typedef enum int {
    NEW_PASS,
    REPLAY_PASS,
    SCRUB_PASS,
    EMPTY,
    CLASS_ONLY,
    SNOOP_AGE,
    SNOOP_CREDIT,
    READ_AGE,
    READ_ROOM,
    BANK_SET,
    CAUSES
  } cause_e;

  string label[CAUSES] = '{
      "new request issued",
      "replay issued",
      "scrub issued",
      "buffer empty, no replay",
      "only heads refused by class",
      "snoop age hold",
      "no spare m_snp credit",
      "late-read age hold",
      "no spare read ID or AR entry",
      "blocked by bank or set"
  };

  // The count starts 1,000 cycles after the first request (warm-up) and stops at the last
  // cycle that had anything to issue, so the drain at the end of a test is left out.
  longint unsigned count[CAUSES];
  longint unsigned kept[CAUSES];
  longint unsigned cycle;
  longint unsigned first_arrival;
  bit arrived;
  int skip;
  cause_e cause;

  initial begin
    if (!$value$plusargs("idle_skip=%d", skip)) skip = 1000;
  end

  // Nothing issued although a replay or an admitted head was waiting. If any of them had its
  // resources, the bank or set rule stopped it. Otherwise the first missing resource is charged.
  logic [REQ_DEPTH-1:0] waiting;
  logic [REQ_DEPTH-1:0] res_ok;
  logic [`CHX_REQ_OP_W-1:0] rpl_opcode;
  logic rpl_res_ok;
  logic rpl_may_read;

  assign waiting = head & admit;
  assign res_ok = (~needs_snoop | {REQ_DEPTH{snp_room && !snp_age_hold}})
                & (~needs_read | {REQ_DEPTH{rd_room && !rd_age_hold}});
  assign rpl_opcode = rpl_req[`CHX_REQ_OPCODE];
  assign rpl_may_read = rpl_opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE,
                                           `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE};
  assign rpl_res_ok = (!(rpl_may_read || rpl_opcode == `CHX_OP_WRITE_UNIQUE)
                       || (snp_room && !snp_age_hold))
                   && (!rpl_may_read || (rd_room && !rd_age_hold));

  always_comb begin
    if (iss_valid && iss_kind == `CHX_PASS_NEW) cause = NEW_PASS;
    else if (iss_valid && iss_kind == `CHX_PASS_REPLAY) cause = REPLAY_PASS;
    else if (iss_valid && iss_kind == `CHX_PASS_SCRUB) cause = SCRUB_PASS;
    else if (waiting == '0 && !rpl_valid) cause = (head == '0) ? EMPTY : CLASS_ONLY;
    else if ((waiting & res_ok) != '0 || (rpl_valid && rpl_res_ok)) cause = BANK_SET;
    else if (snp_age_hold) cause = SNOOP_AGE;
    else if (!snp_room) cause = SNOOP_CREDIT;
    else if (rd_age_hold) cause = READ_AGE;
    else cause = READ_ROOM;
  end

  // RetryAcks sent beside the issue pick
  longint unsigned retries;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      cycle   <= 0;
      retries <= 0;
      for (int index = 0; index < CAUSES; index++) begin
        count[index] <= 0;
        kept[index]  <= 0;
      end
    end else if (sweep_done) begin
      cycle <= cycle + 1;
      if (s_req_valid && !arrived) begin
        arrived <= 1'b1;
        first_arrival <= cycle;
      end
      if (arrived && cycle >= first_arrival + longint'(skip)) begin
        count[cause] <= count[cause] + 1;
        if (retry_go) retries <= retries + 1;
        if (cause != EMPTY) begin
          for (int index = 0; index < CAUSES; index++) begin
            kept[index] <= count[index] + longint'(index == int'(cause));
          end
        end
      end
    end
  end

  function automatic bit is_main();
    string path = where;
    for (int index = 0; index + 11 <= path.len(); index++) begin
      if (path.substr(index, index + 10) == "u_core_main") return 1;
    end
    return 0;
  endfunction

  string where;

  initial where = $sformatf("%m");

  final begin
    longint unsigned total;
    total = 0;
    for (int index = 0; index < CAUSES; index++) total += kept[index];
    if (is_main() && total >= 1000) begin
      $display("stage I slots, %s, %0d cycles:", where, total);
      for (int index = 0; index < CAUSES; index++) begin
        $display("  %-40s %7d  %5.3f", label[index], kept[index],
                 real'(kept[index]) / real'(total));
      end
      $display("  RetryAcks sent beside the issue pick   %7d", retries);
    end
  end

endmodule

bind chx_ingress chx_ingress_idle_mon #(
    .SET_W    (SET_W),
    .REQ_DEPTH(REQ_DEPTH)
) u_ingress_idle_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .sweep_done  (sweep_done),
    .s_req_valid (s_req_valid),
    .iss_valid   (iss_valid),
    .iss_kind    (iss_kind),
    .head        (head),
    .rpl_valid   (rpl_valid),
    .rpl_req     (rpl_req),
    .retry_go    (retry_go),
    .snp_room    (snp_room),
    .snp_age_hold(snp_age_hold),
    .rd_room     (rd_room),
    .rd_age_hold (rd_age_hold),
    .path_ok     (path_ok),
    .admit       (admit),
    .needs_snoop (needs_snoop),
    .needs_read  (needs_read)
);
