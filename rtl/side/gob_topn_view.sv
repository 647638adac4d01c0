// Published view of one side

module gob_topn_view
  import gob_pkg::*;
  import gob_side_pkg::*;
(
    input  gob_shown_t               cache,
    input  logic                     side,
    input  logic       [PRICE_W-1:0] base,
    output gob_view_t                view
);

  logic [NLEV_W-1:0] nlevels;

  assign nlevels = NLEV_W'(cache.used);

  // Best level in full, deeper levels as distances toward the worse side
  always_comb begin
    view         = '0;
    view.nlevels = nlevels;
    if (nlevels != '0) begin
      view.best_price = base + PRICE_W'(cache.entry[0].offset);
      view.best_qty   = cache.entry[0].qty;
      view.best_count = cache.entry[0].count;
    end
    for (int unsigned depth = 0; depth < TOPN_PUB - 1; depth++) begin
      if (NLEV_W'(depth + 1) < nlevels) begin
        view.depth[depth].distance = (side == SIDE_ASK)
                                   ? cache.entry[depth+1].offset - cache.entry[depth].offset
                                   : cache.entry[depth].offset - cache.entry[depth+1].offset;
        view.depth[depth].qty = cache.entry[depth+1].qty;
        view.depth[depth].count = cache.entry[depth+1].count;
      end
    end
  end

endmodule
