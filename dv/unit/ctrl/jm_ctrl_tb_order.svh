// scratchpad ranges of the commands this testbench builds, computed here from the command
// fields, and a check at every engine handshake that no older unfinished command conflicts
typedef struct {
  longint unsigned base;
  longint unsigned range_end;
  bit write;
} tb_range_t;

typedef struct {
  int unsigned order;
  bit engine;
  bit dispatched;
  bit finished;
  bit after_fence;
  int unsigned fence_slot;
  tb_range_t ranges[$];
} tb_command_t;

tb_command_t commands[int unsigned];
int unsigned command_order = 0;
longint unsigned overlap_cycles = 0;
longint unsigned grant_wait_cycles = 0;
int unsigned order_errors = 0;
bit fence_seen = 1'b0;
int unsigned fence_slot = 0;

function automatic void add_range(ref tb_range_t ranges[$], input longint unsigned base,
                                  input longint unsigned bytes, input bit write);
  tb_range_t range;
  range.base = base;
  range.range_end = base + bytes;
  range.write = write;
  ranges.push_back(range);
endfunction

function automatic void note_command(int unsigned slot, logic [CMD_BITS-1:0] data);
  tb_command_t command;
  jm_cmd_dma_t dma;
  jm_cmd_mm_t mm;
  jm_cmd_pp_t pp;
  dma = jm_cmd_dma_t'(data);
  mm = jm_cmd_mm_t'(data);
  pp = jm_cmd_pp_t'(data);
  command.order = command_order++;
  command.engine = 1'b0;
  if (fence_seen && fence_slot == slot) fence_seen = 1'b0;
  command.after_fence = fence_seen;
  command.fence_slot = fence_slot;
  case (data[7:0])
    8'(OP_LOAD), 8'(OP_STORE): begin
      command.engine = 1'b1;
      add_range(command.ranges, dma.spad_addr,
                longint'(dma.row_bytes) + longint'(dma.count1 - 1) * dma.spad_stride1 +
                longint'(dma.count2 - 1) * dma.spad_stride2, data[7:0] == 8'(OP_LOAD));
    end
    8'(OP_MATMUL): begin
      // integer operands in the scratchpad, INT32 output
      command.engine = 1'b1;
      add_range(command.ranges, mm.a_addr, longint'(mm.m_minus1) * mm.a_stride + mm.k_minus1 + 1,
                1'b0);
      add_range(command.ranges, mm.b_addr, longint'(mm.k_minus1) * mm.b_stride + mm.n_minus1 + 1,
                1'b0);
      add_range(command.ranges, mm.c_addr,
                longint'(mm.m_minus1) * mm.c_stride + 4 * (longint'(mm.n_minus1) + 1), 1'b1);
    end
    8'(OP_POSTPROC): begin
      // FP32 in, BF16 out, no row values, reductions or vectors
      command.engine = 1'b1;
      add_range(command.ranges, pp.src_addr,
                longint'(pp.rows_minus1) * pp.src_stride + 4 * (longint'(pp.cols_minus1) + 1),
                1'b0);
      add_range(command.ranges, pp.dst_addr,
                longint'(pp.rows_minus1) * pp.dst_stride + 2 * (longint'(pp.cols_minus1) + 1),
                1'b1);
    end
    8'(OP_FENCE): begin
      fence_seen = 1'b1;
      fence_slot = slot;
    end
    default: ;
  endcase
  commands[slot] = command;
endfunction

function automatic bit conflicts(tb_command_t older, tb_command_t younger);
  foreach (older.ranges[i]) begin
    foreach (younger.ranges[j]) begin
      if ((older.ranges[i].write || younger.ranges[j].write) &&
          older.ranges[i].base < younger.ranges[j].range_end &&
          younger.ranges[j].base < older.ranges[i].range_end) begin
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

task automatic check_dispatch(input string engine, input int unsigned slot);
  if (!commands.exists(slot)) begin
    order_errors++;
    fail($sformatf("%s took slot %0d, which was never written", engine, slot));
    return;
  end
  foreach (commands[other]) begin
    if (commands[other].engine && commands[other].order < commands[slot].order &&
        !commands[other].finished && conflicts(commands[other], commands[slot])) begin
      order_errors++;
      fail($sformatf("%s took slot %0d while older slot %0d with a conflicting range runs",
                     engine, slot, other));
    end
  end
  // every command before the latest fence has retired, so RING_HEAD lies from that fence up to
  // this command
  if (commands[slot].after_fence &&
      ((u_cmd.cmd_regs_status.head - SLOT_W'(commands[slot].fence_slot)) & SLOT_W'(ring_slots() - 1)) >
      ((SLOT_W'(slot) - SLOT_W'(commands[slot].fence_slot)) & SLOT_W'(ring_slots() - 1))) begin
    order_errors++;
    fail($sformatf("%s took slot %0d behind the fence in slot %0d with RING_HEAD at %0d", engine,
                   slot, commands[slot].fence_slot, u_cmd.cmd_regs_status.head));
  end
  commands[slot].dispatched = 1'b1;
endtask

function automatic void note_finished(int unsigned slot);
  if (commands.exists(slot)) commands[slot].finished = 1'b1;
endfunction

always @(posedge clk) begin
  if (rst_n && !cmd_eng_abort) begin
    if (cmd_dma_desc_valid && cmd_dma_desc_ready) check_dispatch("DMA", cmd_dma_desc.job.slot);
    if (cmd_seq_mm_valid && cmd_seq_mm_ready) check_dispatch("sequencer", cmd_seq_mm.job.slot);
    if (cmd_vpu_pp_valid && cmd_vpu_pp_ready) check_dispatch("post-processor", cmd_vpu_pp.job.slot);
    if (dma_cmd_done_valid) note_finished(dma_cmd_done.job.slot);
    if (seq_cmd_done_valid) note_finished(seq_cmd_done.job.slot);
    if (vpu_cmd_done_valid) note_finished(vpu_cmd_done.job.slot);
    if ((int'(!dma_cmd_idle) + int'(!seq_cmd_idle) + int'(u_pp.busy)) >= 2) overlap_cycles++;
    if ((u_cmd.u_dma_queue.head_valid && !sb_cmd_granted[u_cmd.u_dma_queue.head_id]) ||
        (u_cmd.u_mm_queue.head_valid && !sb_cmd_granted[u_cmd.u_mm_queue.head_id]) ||
        (u_cmd.u_pp_queue.head_valid && !sb_cmd_granted[u_cmd.u_pp_queue.head_id])) begin
      grant_wait_cycles++;
    end
  end
end

function automatic void forget_commands();
  commands.delete();
  fence_seen = 1'b0;
endfunction
