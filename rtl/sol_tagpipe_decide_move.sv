`include "sol_assert.svh"

module sol_tagpipe_decide_move
  import sol_pkg::*;
  import sol_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic          valid_i,
    input  tp_op_t        op_i,
    input  tag_look_t     tag_i,
    input  dir_look_t     dir_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  decide_facts_t facts_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  repl_policy_e  repl_i,
    output decision_t     decision_o
);

  localparam logic [RRPV_W-1:0] RRPV_INSERT = RRPV_W'(2);

  logic     victim_dirty;
  line_t    victim_line;
  logic     slot_any;
  slot_id_t slot_pick;
  logic     reloc_slot_any;
  slot_id_t reloc_slot_pick;

  assign victim_dirty    = facts_i.victim_dirty;
  assign victim_line     = facts_i.victim_line;
  assign slot_any        = facts_i.slot_any;
  assign slot_pick       = facts_i.slot_pick;
  assign reloc_slot_any  = facts_i.reloc_slot_any;
  assign reloc_slot_pick = facts_i.reloc_slot_pick;

  // the line a slot placed in op.way is still there, relocated and readable
  logic placed_tag;
  logic placed_home;
  logic placed_here;

  assign placed_tag = tag_i.entries[op_i.way].tag == line_llc_tag(op_i.line);
  assign placed_home = tag_i.entries[op_i.way].home == line_set(op_i.line);
  assign placed_here = !tag_i.quarantine[op_i.way] && tag_i.entries[op_i.way].valid &&
      tag_i.entries[op_i.way].relocated && placed_tag && placed_home;

  // hand-over of a take to a slot
  logic     evacuating;
  logic     take_relocates;
  logic     take_slot_any;
  slot_id_t take_slot;

  assign evacuating     = op_i.maint != MAINT_NONE && op_i.evacuate && !op_i.move_on;
  assign take_relocates = op_i.move_on ? op_i.place != PLACE_DROP : evacuating;
  assign take_slot_any  = take_relocates ? reloc_slot_any : slot_any;
  assign take_slot      = take_relocates ? reloc_slot_pick : slot_pick;

  always_comb begin
    decision_t  d;
    tag_entry_t tag_new;
    dir_entry_t dir_new;
    way_t       way;
    logic       from_victim;

    d           = decision_init(op_i, tag_i, dir_i);
    tag_new     = '0;
    dir_new     = '0;
    way         = '0;
    from_victim = 1'b0;

    unique case (op_i.op)

      // placement of a slot's line into the set the slot found, or back into its home set
      TP_MOVE_PLACE: begin
        if (op_i.place != PLACE_DROP && (tag_i.invalid_valid || tag_i.victim_valid)) begin
          way           = tag_i.invalid_valid ? tag_i.invalid_way : tag_i.victim_way;
          from_victim   = !tag_i.invalid_valid;
          tag_new.valid = 1'b1;
          tag_new.part  = op_i.part;
          tag_new.tag   = line_llc_tag(op_i.line);
          tag_new.home  = line_set(op_i.line);
          if (op_i.place == PLACE_HOME) begin
            tag_new.dirty = op_i.dirty;
          end else begin
            tag_new.relocated = 1'b1;
            tag_new.priv      = 1'b1;
          end
          if (from_victim) begin
            d.cam_llc        = 1'b1;
            d.victim_line    = victim_line;
            d.victim_read    = victim_dirty;
            d.victim_release = victim_dirty;
          end
          d.tag_entries[way] = tag_new;
          d.res.way          = way;
          d.res.way_valid    = 1'b1;
          d.repl             = repl_insert(repl_i, tag_i, from_victim, way, RRPV_INSERT);

          // A drop, or a home placement with no room, sends a dirty line to memory through an
          // entry the slot fills. A drop never touches the row otherwise.
        end else if (op_i.place inside {PLACE_HOME, PLACE_DROP}) begin
          d.wb_only     = op_i.dirty;
          d.victim_line = op_i.line;

          // the drop of a line whose entry was lost also clears the way the slot placed it in
          if (op_i.place == PLACE_DROP && op_i.way_valid && placed_here) begin
            d.tag_entries[op_i.way] = '0;
          end
        end else begin
          d.res.status = RES_REPLAY;
        end
      end

      // Pointer of a finished relocation into the line's entry. An entry lost to an
      // uncorrectable error since the hand-over is written back quarantined without a pointer,
      // and the slot then drops the line.
      TP_MOVE_POINTER: begin
        if (dir_i.quarantine[op_i.dir_way]) begin
          d.dir_entries[op_i.dir_way] = dir_clear_pointer(dir_i.entries[op_i.dir_way]);
          d.res.stale                 = 1'b1;
        end else begin
          dir_new                     = dir_i.entries[op_i.dir_way];
          dir_new.ptr_valid           = 1'b1;
          dir_new.ptr_set             = op_i.set;
          dir_new.ptr_way             = op_i.way;
          dir_new.reloc_dirty         = op_i.dirty;
          d.dir_entries[op_i.dir_way] = dir_new;
          d.count_relocation          = 1'b1;
        end
      end

      // A relocated line is taken out of its way into a slot, which relocates the line of a
      // move-on or an evacuation and otherwise returns or drops it. The take of any other
      // internal request only clears the way.
      TP_MOVE_TAKE: begin
        if (op_i.maint != MAINT_NONE && !op_i.evacuate && !op_i.move_on) begin
          d.tag_entries[op_i.way]    = '0;
          d.tag_quarantine[op_i.way] = 1'b0;
          d.res.way                  = op_i.way;
        end else if (take_slot_any) begin
          d.tag_entries[op_i.way] = '0;
          d.take_valid            = 1'b1;
          d.take.slot             = take_slot;
          d.take.kind             = take_relocates ? MOVE_RELOCATE : MOVE_RETURN;
          d.take.line             = op_i.line;
          d.take.dirty            = op_i.dirty;
          d.take.drop             = !take_relocates && (op_i.move_on || tag_i.quarantine[op_i.way]);
          d.take.source           = op_i.set;
          d.reloc_read            = 1'b1;
          d.res.way               = op_i.way;
          d.res.rel_valid         = 1'b1;
          d.res.vic_line          = op_i.line;

          // A move-on from a quarantined way gives the line the requester's partition, not the
          // damaged field. The take of a return comes after its entry was freed and names none.
          d.take.part    = op_i.move_on && tag_i.quarantine[op_i.way] ? op_i.part :
                           tag_i.entries[op_i.way].part;
          d.take.dir_way = op_i.move_on || evacuating ? op_i.dir_way : '0;
        end else begin
          d.res.status = RES_REPLAY;
        end
      end

      default: ;
    endcase

    decision_o = d;
  end

  `SOL_ASSERT(
      lost_pointer_counts_nothing,
      valid_i && op_i.op == TP_MOVE_POINTER && decision_o.res.stale |-> !decision_o.count_relocation && decision_o.dir_quarantine[op_i.dir_way] && !decision_o.dir_entries[op_i.dir_way].ptr_valid,
      clk_i, rst_ni)
  `SOL_ASSERT(
      pointer_leaves_tags,
      valid_i && op_i.op == TP_MOVE_POINTER |-> decision_o.tag_entries == tag_i.entries && decision_o.repl == tag_i.repl,
      clk_i, rst_ni)

endmodule
