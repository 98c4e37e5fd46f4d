// W slot reuse proof harness

module oyx_job_wslot_fv
  import oyx_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   clear_i,
    input logic   start_i,
    input logic   two_prbs_i,
    input logic   two_occ_i,
    input logic   fold_i,
    input wslot_t fold_slot_i,
    input logic   free_i,
    input wslot_t free_slot_i
);

  localparam int unsigned TasksW = 2;

  logic   one_free;
  logic   two_free;
  wslot_t first;
  wslot_t second;
  logic   idle;
  logic   take;
  logic   take_two;
  logic   fold;
  logic   release_slot;

  // Start a pair only when its PRBs find slots, as the command generator does
  assign take = start_i && (two_prbs_i ? two_free : one_free);
  assign take_two = two_prbs_i;

  oyx_job_wslot dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .take_i      (take),
      .take_two_i  (take_two),
      .one_free_o  (one_free),
      .two_free_o  (two_free),
      .first_o     (first),
      .second_o    (second),
      .free_valid_i(release_slot),
      .free_i      (free_slot_i),
      .idle_o      (idle)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  // Abstract fold: a PRB of two occasions brings two tasks to fold, one of one occasion brings
  // one. Tasks fold in any order and at any time, and a slot is released at any time after the
  // last fold of its PRB, once.
  logic [NumWSlots-1:0]             used_q;
  logic [NumWSlots-1:0][TasksW-1:0] waiting_q;

  assign fold = fold_i && (waiting_q[fold_slot_i] != '0);
  assign release_slot = free_i && used_q[free_slot_i] && (waiting_q[free_slot_i] == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      used_q    <= '0;
      waiting_q <= '0;
    end else begin
      if (fold) waiting_q[fold_slot_i] <= waiting_q[fold_slot_i] - 1'b1;
      if (release_slot) used_q[free_slot_i] <= 1'b0;
      if (take) begin
        used_q[first] <= 1'b1;
        waiting_q[first] <= (two_occ_i && !two_prbs_i) ? TasksW'(2) : TasksW'(1);
        if (take_two) begin
          used_q[second]    <= 1'b1;
          waiting_q[second] <= TasksW'(1);
        end
      end
    end
  end

  // Slot numbers past NumWSlots never occur, which matters at six slots
  always_comb begin
    if (first_q) assume (!rst_ni);
    assume (32'(fold_slot_i) < NumWSlots);
    assume (32'(free_slot_i) < NumWSlots);
  end

  // A slot is taken only when free and with no task of an earlier PRB waiting for its fold, the
  // free mask agrees with the slots in use, and the lowest free slots are taken
  always_comb begin
    if (rst_ni && !first_q) begin
      for (int w = 0; w < NumWSlots; w++) begin
        assert (dut.free_q[w] == !used_q[w]);
        if (!used_q[w]) assert (waiting_q[w] == '0);
        assert (waiting_q[w] <= TasksW'(2));
      end
      if (take) begin
        assert (!used_q[first] && (waiting_q[first] == '0));
        for (int w = 0; w < NumWSlots; w++) begin
          if (wslot_t'(w) < first) assert (used_q[w]);
        end
      end
      if (take && take_two) begin
        assert (first != second);
        assert (!used_q[second] && (waiting_q[second] == '0));
        for (int w = 0; w < NumWSlots; w++) begin
          if ((wslot_t'(w) < second) && (wslot_t'(w) != first)) assert (used_q[w]);
        end
      end
      if (release_slot) assert (!dut.free_q[free_slot_i]);
      assert (idle == (used_q == '0));
      assert (one_free == (used_q != '1));
    end
  end

  // Reach every slot in use, and a slot reused after its release
  logic [NumWSlots-1:0] released_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (release_slot) begin
      released_q[free_slot_i] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      cover (used_q == '1);
      cover (take && take_two && released_q[second]);
    end
  end

endmodule
