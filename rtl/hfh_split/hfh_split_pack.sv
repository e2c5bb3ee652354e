// Message window extraction from the raw beats each source has stored.
module hfh_split_pack (
    input logic clk,
    input logic rst_n,

    // Stored beats of the source the framer steps in the next cycle
    input logic                               read,
    input logic [hfh_split_pkg::SOURCE_W-1:0] read_source,

    input logic                       step_take,
    input hfh_split_pkg::place_t      step,
    input hfh_split_pkg::window_pos_t window_bytes, // of the message ending here

    output logic [hfh_pkg::WINDOW_W-1:0] window
);

  import hfh_pkg::*;
  import hfh_split_pkg::*;

  localparam int unsigned JOINED_W = SLOTS * MRG_DATA_W;

  logic  [MRG_DATA_W-1:0] stored         [SLOTS];
  logic  [MRG_DATA_W-1:0] beats          [SLOTS];
  logic  [  JOINED_W-1:0] joined;
  logic  [  JOINED_W-1:0] shifted;
  logic  [MRG_DATA_W-1:0] written;
  logic  [  SOURCE_W-1:0] written_source;
  slot_t                  written_slot;
  logic                   written_valid;
  logic                   write;

  assign write = step_take && step.store;

  // SLOT REGISTER FILES
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    hfh_ram_rf #(
        .DEPTH(SOURCES),
        .WIDTH(MRG_DATA_W)
    ) u_beats (
        .write_clk (clk),
        .write     (write && step.store_slot == slot_t'(slot)),
        .write_addr(step.source),
        .wdata     (step.data),
        .read_clk  (clk),
        .read      (read),
        .read_addr (read_source),
        .rdata     (stored[slot])
    );
  end

  // LAST WRITE COPY
  // The read for the next step meets the write of this one on the same edge and returns the old
  // word, so the beat just written is kept and replaces its slot when the source matches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid  <= 1'b0;
      written_source <= '0;
      written_slot   <= '0;
    end else begin
      written_valid <= write;
      if (write) begin
        written_source <= step.source;
        written_slot   <= step.store_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      written <= step.data;
    end
  end

  // BEAT SELECT
  // The beat a message ends in is never read back. It comes straight from the step.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (step.end_slot == slot_t'(slot)) begin
        beats[slot] = step.data;
      end else if (written_valid && written_source == step.source &&
                   written_slot == slot_t'(slot)) begin
        beats[slot] = written;
      end else begin
        beats[slot] = stored[slot];
      end
      joined[slot*MRG_DATA_W+:MRG_DATA_W] = beats[slot];
    end
  end

  // EXTRACTION
  assign shifted = joined >> {step.start, 3'b000};

  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      window[8*index+:8] = (WINDOW_POS_W'(index) < window_bytes) ? shifted[8*index+:8] : 8'h00;
    end
  end

endmodule
