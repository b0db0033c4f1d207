// Group commits of a layer's configuration and the release of the shadow.
module cn_cmd_commit (
    input  logic clk,
    input  logic rst_n,
    input  logic take,               // pulse, the sequencer takes an entry
    input  logic early_taken,        // its load group already committed
    input  logic early_start,        // pulse, commit the load group of the next entry
    input  logic commit_state,
    input  logic store_open,         // the store group may commit
    input  logic load_idle,
    input  logic nodes_empty,
    input  logic store_idle,
    output logic commit_load,
    output logic commit_compute,
    output logic commit_store,
    output logic shadow_release,
    output logic committed_load,
    output logic committed_compute,
    output logic committed_store
);

  logic released;  // shadow handed back to the front end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_load    <= 1'b0;
      committed_compute <= 1'b0;
      committed_store   <= 1'b0;
      released          <= 1'b0;
      commit_load       <= 1'b0;
      commit_compute    <= 1'b0;
      commit_store      <= 1'b0;
      shadow_release    <= 1'b0;
    end else begin
      commit_load    <= 1'b0;
      commit_compute <= 1'b0;
      commit_store   <= 1'b0;
      shadow_release <= 1'b0;

      // EARLY LOAD COMMIT
      if (early_start) commit_load <= 1'b1;

      // STORE GROUP COMMIT
      // The shadow is released only once all three groups have taken it.
      if (store_open && !committed_store && store_idle) begin
        commit_store    <= 1'b1;
        committed_store <= 1'b1;
      end
      if (store_open && committed_load && committed_compute && committed_store && !released) begin
        shadow_release <= 1'b1;
        released       <= 1'b1;
      end

      if (take) begin
        committed_load    <= early_taken;
        committed_compute <= 1'b0;
        committed_store   <= 1'b0;
        released          <= 1'b0;
      end

      // LOAD AND COMPUTE GROUPS
      // Each group commits once its own engine is quiet. The store group can
      // follow in B_RUN, because writes of a context that gave way may still
      // wait for their B responses.
      if (commit_state) begin
        if (!committed_load && load_idle) begin
          commit_load    <= 1'b1;
          committed_load <= 1'b1;
        end
        if (!committed_compute && nodes_empty) begin
          commit_compute    <= 1'b1;
          committed_compute <= 1'b1;
        end
      end
    end
  end

endmodule
