module zk_ts_queue #(
    parameter  int LAYERS       = 3,
    parameter  int PLACES       = 192,
    parameter  int PACKET_WORDS = 94,
    parameter  int WORD_W       = 16,
    parameter  int FLAG_W       = 3,
    localparam int WORDS        = PLACES * PACKET_WORDS,
    localparam int ADDR_W       = $clog2(WORDS),
    localparam int PLACE_W      = $clog2(PLACES),
    localparam int COUNT_W      = $clog2(PLACES + 1),
    localparam int PWORD_W      = $clog2(PACKET_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_test_mode,

    // place taken at a packet's first byte
    input  logic              i_alloc,
    input  logic [       1:0] i_alloc_layer,
    input  logic [FLAG_W-1:0] i_alloc_flags,
    output logic              o_full,

    // word writes in packet order, second to the reads
    input  logic              i_wr_valid,
    input  logic [WORD_W-1:0] i_wr_data,
    input  logic              i_wr_last,
    input  logic [       1:0] i_wr_layer,
    output logic              o_wr_done,

    // head packet per layer
    output logic [LAYERS-1:0]             o_head_valid,
    output logic [LAYERS-1:0][FLAG_W-1:0] o_head_flags,
    input  logic [LAYERS-1:0]             i_purge,

    // reads of one layer's head packet, in order
    input  logic [LAYERS-1:0]             i_rd_issue,
    output logic [LAYERS-1:0][WORD_W-1:0] o_rd_data,
    input  logic [LAYERS-1:0]             i_exempt,
    output logic                          o_busy
);

  localparam logic [PLACE_W-1:0] LAST_PLACE = PLACE_W'(PLACES - 1);
  localparam logic [PWORD_W-1:0] LAST_WORD = PWORD_W'(PACKET_WORDS - 1);
  localparam logic [COUNT_W-1:0] POOL_COUNT = COUNT_W'(PLACES);
  localparam logic [ADDR_W-1:0] STRIDE = ADDR_W'(PACKET_WORDS);

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // One link per place serves every list, because a place is in exactly one of them: the free
  // list or the list of the layer that holds it. Links and flags are 192 x 8 and 192 x 7 bits.
  logic [PLACE_W-1:0] link_r[PLACES];
  logic [FLAG_W-1:0] flags_r[PLACES];

  logic [PLACE_W-1:0] free_head_r;
  logic [PLACE_W-1:0] free_head_nxt;
  logic [PLACE_W-1:0] free_tail_r;
  logic [PLACE_W-1:0] free_tail_nxt;
  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;

  logic [PLACE_W-1:0] head_r[LAYERS];
  logic [PLACE_W-1:0] head_nxt[LAYERS];
  logic [PLACE_W-1:0] tail_r[LAYERS];
  logic [PLACE_W-1:0] tail_nxt[LAYERS];
  logic [COUNT_W-1:0] used_r[LAYERS];
  logic [COUNT_W-1:0] used_nxt[LAYERS];
  logic [COUNT_W-1:0] ready_r[LAYERS];
  logic [COUNT_W-1:0] ready_nxt[LAYERS];

  logic [PLACE_W-1:0] free_head;
  logic [LAYERS-1:0] push;
  logic [LAYERS-1:0] pop;
  logic [LAYERS-1:0] rd_done;
  logic [LAYERS-1:0] wr_into;
  logic [LAYERS-1:0] keep;
  logic keep_any;
  logic release_any;
  logic [PLACE_W-1:0] release_place;
  logic [PLACE_W-1:0] keep_place;
  logic [PLACE_W-1:0] alloc_tail;
  logic alloc_link;
  logic release_link;
  logic rd_any;
  logic wr_do;
  logic pointer_en;
  logic [PWORD_W-1:0] rd_word_r;

  assign free_head = free_head_r;
  assign rd_any = (i_rd_issue != '0);

  // reads have the port first
  assign wr_do = i_wr_valid && !rd_any && dp_rst_n;
  assign o_wr_done = wr_do;
  assign o_full = (free_count_r == '0);

  // heads
  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      o_head_valid[layer] = (ready_r[layer] != '0);
      o_head_flags[layer] = flags_r[head_r[layer]];
    end
  end

  // list moves
  always_comb begin
    release_any   = 1'b0;
    release_place = '0;
    keep_any      = 1'b0;
    keep_place    = '0;
    alloc_tail    = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      push[layer] = i_alloc && (int'(i_alloc_layer) == layer);
      wr_into[layer] = wr_do && i_wr_last && (int'(i_wr_layer) == layer);
      rd_done[layer] = i_rd_issue[layer] && (rd_word_r == LAST_WORD);
      pop[layer] = rd_done[layer] || i_purge[layer];
      keep[layer] = i_exempt[layer] && !rd_done[layer];
      if (pop[layer]) begin
        release_any   = 1'b1;
        release_place = head_r[layer];
      end
      if (keep[layer]) begin
        keep_any   = 1'b1;
        keep_place = head_r[layer];
      end
      if (push[layer]) begin
        alloc_tail = tail_r[layer];
      end
    end
  end

  // pointers and counts
  // A list left empty by a pop in the same clock takes a pushed place as its head, and its old
  // tail is not linked.
  always_comb begin
    free_count_nxt = free_count_r - COUNT_W'(i_alloc) + COUNT_W'(release_any);
    free_head_nxt  = free_head_r;
    free_tail_nxt  = free_tail_r;
    release_link   = 1'b0;
    if (i_alloc) begin
      free_head_nxt = link_r[free_head_r];
    end
    if (release_any) begin
      free_tail_nxt = release_place;
      if (free_count_r - COUNT_W'(i_alloc) == '0) begin
        free_head_nxt = release_place;
      end else begin
        release_link = 1'b1;
      end
    end

    alloc_link = 1'b0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      used_nxt[layer]  = used_r[layer] + COUNT_W'(push[layer]) - COUNT_W'(pop[layer]);
      ready_nxt[layer] = ready_r[layer] + COUNT_W'(wr_into[layer]) - COUNT_W'(pop[layer]);
      head_nxt[layer]  = head_r[layer];
      tail_nxt[layer]  = tail_r[layer];
      if (pop[layer]) begin
        head_nxt[layer] = link_r[head_r[layer]];
      end
      if (push[layer]) begin
        tail_nxt[layer] = free_head_r;
        if (used_r[layer] - COUNT_W'(pop[layer]) == '0) begin
          head_nxt[layer] = free_head_r;
        end else begin
          alloc_link = 1'b1;
        end
      end
    end

    // the packet in flight keeps its place through a datapath reset, nothing else does
    if (!i_dp_rst_n) begin
      free_head_nxt = (keep_any && keep_place == '0) ? PLACE_W'(1) : '0;
      free_tail_nxt = (keep_any && keep_place == LAST_PLACE) ? LAST_PLACE - 1'b1 : LAST_PLACE;
      free_count_nxt = keep_any ? POOL_COUNT - 1'b1 : POOL_COUNT;
      release_link = 1'b0;
      alloc_link = 1'b0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        head_nxt[layer]  = head_r[layer];
        tail_nxt[layer]  = head_r[layer];
        used_nxt[layer]  = COUNT_W'(keep[layer]);
        ready_nxt[layer] = COUNT_W'(keep[layer]);
      end
    end
  end

  assign pointer_en = i_alloc || release_any || wr_do || rd_any || !i_dp_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_head_r  <= '0;
      free_tail_r  <= LAST_PLACE;
      free_count_r <= POOL_COUNT;
      for (int layer = 0; layer < LAYERS; layer++) begin
        head_r[layer]  <= '0;
        tail_r[layer]  <= '0;
        used_r[layer]  <= '0;
        ready_r[layer] <= '0;
      end
    end else if (pointer_en) begin
      free_head_r  <= free_head_nxt;
      free_tail_r  <= free_tail_nxt;
      free_count_r <= free_count_nxt;
      for (int layer = 0; layer < LAYERS; layer++) begin
        head_r[layer]  <= head_nxt[layer];
        tail_r[layer]  <= tail_nxt[layer];
        used_r[layer]  <= used_nxt[layer];
        ready_r[layer] <= ready_nxt[layer];
      end
    end
  end

  // links
  // A reset chains every place in order into the free list. A kept place is left out by linking
  // the place before it to the place after it.
  always_ff @(posedge i_clk) begin
    for (int place = 0; place < PLACES; place++) begin
      if (!i_rst_n) begin
        link_r[place] <= PLACE_W'(unsigned'(place + 1));
      end else if (!i_dp_rst_n) begin
        link_r[place] <= (keep_any && PLACE_W'(unsigned'(place + 1)) == keep_place) ?
            PLACE_W'(unsigned'(place + 2)) : PLACE_W'(unsigned'(place + 1));
      end else if (alloc_link && alloc_tail == PLACE_W'(unsigned'(place))) begin
        link_r[place] <= free_head_r;
      end else if (release_link && free_tail_r == PLACE_W'(unsigned'(place))) begin
        link_r[place] <= release_place;
      end
    end
  end

  // packet flags of each place
  always_ff @(posedge i_clk) begin
    for (int place = 0; place < PLACES; place++) begin
      if (i_alloc && dp_rst_n && free_head_r == PLACE_W'(unsigned'(place))) begin
        flags_r[place] <= i_alloc_flags;
      end
    end
  end

  // write address
  // The base of a new packet is formed the clock after its place is taken, which is before its
  // first word can be written. The last word of the packet before may still be waiting, so the
  // running address is switched to the new base only after a last word.
  logic [PLACE_W-1:0] wr_place_r;
  logic base_pending_r;
  logic [ADDR_W-1:0] wr_base_r;
  logic wr_start_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] wr_addr;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      wr_place_r <= free_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      base_pending_r <= 1'b0;
    end else if (i_alloc || base_pending_r) begin
      base_pending_r <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (base_pending_r) begin
      wr_base_r <= ADDR_W'(wr_place_r) * STRIDE;
    end
  end

  assign wr_addr = wr_start_r ? wr_base_r : wr_addr_r;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      wr_start_r <= 1'b1;
      wr_addr_r  <= '0;
    end else if (wr_do) begin
      wr_start_r <= i_wr_last;
      wr_addr_r  <= wr_addr + 1'b1;
    end
  end

  // read address, base of each layer's head formed the clock after the head moves
  logic [LAYERS-1:0] head_moved_r;
  logic [LAYERS-1:0] head_moved_nxt;
  logic [ADDR_W-1:0] head_base_r[LAYERS];
  logic [ADDR_W-1:0] rd_base;
  logic [ADDR_W-1:0] rd_addr;
  logic base_en;

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      head_moved_nxt[layer] = dp_rst_n && (pop[layer] || (push[layer] && used_r[layer] == '0));
    end
  end

  assign base_en = (head_moved_nxt != '0) || (head_moved_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_moved_r <= '0;
    end else if (base_en) begin
      head_moved_r <= head_moved_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (head_moved_r[layer]) begin
        head_base_r[layer] <= ADDR_W'(head_r[layer]) * STRIDE;
      end
    end
  end

  always_comb begin
    rd_base = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (i_rd_issue[layer]) begin
        rd_base = head_base_r[layer];
      end
    end
  end

  assign rd_addr = rd_base + ADDR_W'(rd_word_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r <= '0;
    end else if (!i_dp_rst_n && !keep_any) begin
      rd_word_r <= '0;
    end else if (rd_any) begin
      rd_word_r <= (rd_word_r == LAST_WORD) ? '0 : rd_word_r + 1'b1;
    end
  end

  logic [WORD_W-1:0] rd_data;

  zk_spram #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_test_mode(i_test_mode),
      .i_ce   ((rd_any || wr_do) && i_rst_n),
      .i_we   (wr_do),
      .i_addr (rd_any ? rd_addr : wr_addr),
      .i_wdata(i_wr_data),
      .o_rdata(rd_data),
      .i_sleep(1'b0)
  );

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      o_rd_data[layer] = rd_data;
    end
  end

  assign o_busy = base_pending_r || (head_moved_r != '0);

`ifndef SYNTHESIS
  // place ownership, kept for checking only
  logic [ PLACES-1:0] owned_r;
  logic [PLACE_W-1:0] wr_owner_r;
  logic [COUNT_W+1:0] used_total;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      owned_r <= '0;
      if (i_rst_n && keep_any) begin
        owned_r[keep_place] <= 1'b1;
      end
    end else begin
      if (release_any) begin
        owned_r[release_place] <= 1'b0;
      end
      if (i_alloc) begin
        owned_r[free_head] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_do && wr_start_r) begin
      wr_owner_r <= wr_place_r;
    end
  end

  function automatic logic [PLACE_W-1:0] rd_addr_place();
    logic [PLACE_W-1:0] place;
    place = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (i_rd_issue[layer]) begin
        place = head_r[layer];
      end
    end
    return place;
  endfunction

  always_comb begin
    used_total = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      used_total = used_total + (COUNT_W + 2)'(used_r[layer]);
    end
  end

  a_free_plus_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (used_total + (COUNT_W + 2)'(free_count_r)) == (COUNT_W + 2)'(POOL_COUNT));
  a_owned_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(owned_r) == int'(used_total));
  a_alloc_free_place :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      i_alloc |-> (!o_full && !owned_r[free_head]));
  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) release_any |-> owned_r[release_place]);
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pop));
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_issue));
  a_one_exempt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_exempt));
  a_alloc_layer_built :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) i_alloc |-> (int'(i_alloc_layer) < LAYERS));
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_any |-> ((i_rd_issue & o_head_valid) != '0) && owned_r[rd_addr_place()]);
  a_read_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_any && rd_word_r == '0) |-> (rd_addr == ADDR_W'(rd_addr_place()) * STRIDE));
  a_purge_whole :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (i_purge != '0) |-> (((i_purge & o_head_valid) != '0) && rd_word_r == '0 && !rd_any));
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (wr_do && !wr_start_r) |-> owned_r[wr_owner_r]);
  a_write_at_base :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (wr_do && wr_start_r) |-> (!base_pending_r && owned_r[wr_place_r]));


  a_links_apart :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
      (alloc_link && release_link) |-> (alloc_tail != free_tail_r));
  a_free_head_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (free_count_r != '0) |-> !owned_r[free_head_r]);

  for (genvar layer = 0; layer < LAYERS; layer++) begin : g_layer_check
    a_ready_in_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r[layer] <= used_r[layer]);
  end
`endif

endmodule
