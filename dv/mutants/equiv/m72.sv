// Row m72 against the unmutated R header buffer, both from reset with the same inputs

`include "chx_defines.vh"

module equiv_m72 #(
    parameter DEPTH = `CHX_RDATA_FIFO,
    parameter TRK_W = 2,
    parameter RID_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push_valid,
    input wire [RID_W-1:0] push_rid,
    input wire [TRK_W-1:0] push_trk,
    input wire             push_last,
    input wire             push_err,
    input wire             rdf_pop,
    input wire             enable
);

  wire                  gold_valid;
  wire [     TRK_W-1:0] gold_trk;
  wire                  gold_beat;
  wire [`CHX_RDF_W+1:0] gold_slot;
  wire                  gold_err;
  wire                  gold_rready;
  wire                  mutant_valid;
  wire [     TRK_W-1:0] mutant_trk;
  wire                  mutant_beat;
  wire [`CHX_RDF_W+1:0] mutant_slot;
  wire                  mutant_err;
  wire                  mutant_rready;

  chx_axi_rdata #(
      .DEPTH(DEPTH),
      .TRK_W(TRK_W),
      .RID_W(RID_W)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_rid  (push_rid),
      .push_trk  (push_trk),
      .push_last (push_last),
      .push_err  (push_err),
      .rdf_valid (gold_valid),
      .rdf_trk   (gold_trk),
      .rdf_beat  (gold_beat),
      .rdf_slot  (gold_slot),
      .rdf_err   (gold_err),
      .rdf_pop   (rdf_pop),
      .enable    (enable),
      .rready    (gold_rready)
  );

  chx_axi_rdata_mutant #(
      .DEPTH(DEPTH),
      .TRK_W(TRK_W),
      .RID_W(RID_W)
  ) u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_rid  (push_rid),
      .push_trk  (push_trk),
      .push_last (push_last),
      .push_err  (push_err),
      .rdf_valid (mutant_valid),
      .rdf_trk   (mutant_trk),
      .rdf_beat  (mutant_beat),
      .rdf_slot  (mutant_slot),
      .rdf_err   (mutant_err),
      .rdf_pop   (rdf_pop),
      .enable    (enable),
      .rready    (mutant_rready)
  );

  // outputs as the snoop unit reads them, the entry fields only with their valid
  wire outputs_agree = gold_valid == mutant_valid && gold_rready == mutant_rready &&
      (!gold_valid || (gold_trk == mutant_trk && gold_beat == mutant_beat &&
                       gold_slot == mutant_slot && gold_err == mutant_err));

  // Every register with a reset agrees, except the paired flag of a free entry. A push clears
  // that flag before the entry is read, so we compare it for live entries only.
  wire state_agree = u_gold.valid_reg == u_mutant.valid_reg &&
      u_gold.beat_reg == u_mutant.beat_reg && u_gold.leave_reg == u_mutant.leave_reg &&
      u_gold.err_reg == u_mutant.err_reg && u_gold.count_reg == u_mutant.count_reg &&
      u_gold.push_ptr_reg == u_mutant.push_ptr_reg &&
      u_gold.push_lap_reg == u_mutant.push_lap_reg &&
      u_gold.rready_reg == u_mutant.rready_reg && u_gold.rready_d1_reg == u_mutant.rready_d1_reg &&
      u_gold.rready_d2_reg == u_mutant.rready_d2_reg &&
      u_gold.rready_d3_reg == u_mutant.rready_d3_reg &&
      ((u_gold.paired_reg ^ u_mutant.paired_reg) & u_gold.valid_reg) == {DEPTH{1'b0}};

  // Fields without a reset start apart in the two copies, and they agree once their entry is live.
  wire [DEPTH-1:0] entry_agree;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : gen_entry
      assign entry_agree[e] = u_gold.lap_reg[e] == u_mutant.lap_reg[e] &&
          u_gold.older_reg[e] == u_mutant.older_reg[e] && (!u_gold.valid_reg[e] ||
          (u_gold.rid_reg[e] == u_mutant.rid_reg[e] && u_gold.trk_reg[e] == u_mutant.trk_reg[e] &&
           (!u_gold.paired_reg[e] || u_gold.partner_reg[e] == u_mutant.partner_reg[e])));
    end
  endgenerate

  // Age order of the live entries, which makes the oldest candidate unique, so the picked entry
  // is live. This holds for the unmutated buffer alone and keeps unreachable states out of the
  // induction.
  wire [DEPTH*DEPTH*DEPTH-1:0] order_ok;

  genvar a;
  genvar b;
  genvar c;
  generate
    for (a = 0; a < DEPTH; a = a + 1) begin : gen_first
      for (b = 0; b < DEPTH; b = b + 1) begin : gen_second
        for (c = 0; c < DEPTH; c = c + 1) begin : gen_third
          wire live = u_gold.valid_reg[a] && u_gold.valid_reg[b] && u_gold.valid_reg[c];
          wire [DEPTH-1:0] row_a = u_gold.older_reg[a];
          wire [DEPTH-1:0] row_b = u_gold.older_reg[b];
          assign order_ok[(a*DEPTH+b)*DEPTH+c] = !row_a[a] && (!live || a == b ||
              (row_a[b] != row_b[a] && (!(row_a[b] && row_b[c]) || row_a[c] || a == c)));
        end
      end
    end
  endgenerate

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);

    // The snoop unit pops only a presented entry (rdf_pop is rdf_valid with a CompData credit).
    if (rdf_pop) assume (gold_valid);
    if (started_reg) begin
      a_outputs : assert (outputs_agree);
      a_state : assert (state_agree);
      a_entries : assert (&entry_agree);
      a_order : assert (&order_ok);
    end
  end
`endif

endmodule
