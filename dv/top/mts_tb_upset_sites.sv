// Upset sites inside the switch core, reached from a module bound into it
package mts_tb_upset_pkg;
  event request;
  event done;
  int site;
  int address;
  int bit_index;
  bit found;

  // Fields of a waiting queue head, for site 11
  typedef enum int {
    HeadLength,
    HeadRtagAction,
    HeadCell,
    HeadCheck,
    HeadValid
  } head_field_e;

  localparam int HeadSite = 11;
  int head_port;
  int head_class;
  head_field_e head_field;

  // flip_head(port, class, field, bit) flips bit (modulo the field width) of one field of the
  // head word of the queue (port, class), on a falling clock edge, and returns after the next
  // one. The head keeps the flipped bit until its copy is taken or it is replaced. HeadValid
  // flips copy bit % 3 of the head's valid flag instead, which the vote restores at that edge.
  task automatic flip_head(int port, int traffic_class, head_field_e field, int field_bit);
    site = HeadSite;
    head_port = port;
    head_class = traffic_class;
    head_field = field;
    bit_index = field_bit;
    fork
      @(done);
      ->request;
    join
  endtask
endpackage

// Bound into mts_switch_core, so the instance names below resolve upwards in whichever variant
// the testbench builds. Bit indexes wrap at each site's code word width.
module mts_tb_upset_sites;
  import mts_tb_upset_pkg::*;

  function automatic int code_width(int data_width);
    return data_width + (data_width <= 11 ? 5 : data_width <= 26 ? 6 : data_width <= 57 ? 7 : 8);
  endfunction

  // Head words hold the descriptor (cell, length, R-TAG action from the top bit down) with the
  // six check bits above it
  function automatic int head_bit(head_field_e field, int index);
    case (field)
      HeadRtagAction: return index % $bits(mts_pkg::rtag_action_e);
      HeadLength: return $bits(mts_pkg::rtag_action_e) + index % mts_pkg::LenW;
      HeadCell: return $bits(mts_pkg::rtag_action_e) + mts_pkg::LenW + index % mts_pkg::CellW;
      default: return mts_pkg::DescriptorW + index % 6;
    endcase
  endfunction

  initial begin
    forever begin
      @(request);
      found = 1;
      case (site)
        0:
        u_buffer.u_ram.flip_bit(address % u_buffer.BUF_DEPTH,
                                bit_index % (72 * u_buffer.BUF_LANES));
        1:
        u_cell_mgr.u_link.flip_bit(address % 1024, bit_index % code_width(u_cell_mgr.u_link.DATA_W
                                   ));
        2:
        u_cell_mgr.u_info_low.flip_bit(address % 1024, bit_index % code_width(
                                       u_cell_mgr.u_info_low.DATA_W));
        3:
        u_cell_mgr.u_count.flip_bit(address % 1024, bit_index % code_width(u_cell_mgr.u_count.DATA_W
                                    ));
        4:
        u_queue_mgr.u_ring.flip_bit(address % u_queue_mgr.RingDepth, bit_index % code_width(
                                    u_queue_mgr.u_ring.DATA_W));
        5:
        u_lookup.gen_way[0].u_main.flip_bit(address % 128, bit_index % code_width(
                                            u_lookup.gen_way[0].u_main.DATA_W));
        6:
        u_frer.gen_lane[0].u_ram.flip_bit(address % 64, bit_index % code_width(
                                          u_frer.gen_lane[0].u_ram.DATA_W));
        7:
        u_gates.u_store.gen_copy[0].u_ram.flip_bit(
            address % u_gates.u_store.gen_copy[0].u_ram.DEPTH,
            bit_index % u_gates.u_store.gen_copy[0].u_ram.WIDTH);
        8: begin
          // One bit of one PTP time count copy, for one cycle
          u_ptp_clock.gen_clock[0].gen_copy[0].u_copy.state.value[bit_index % 96] =
              ~u_ptp_clock.gen_clock[0].gen_copy[0].u_copy.state.value[bit_index % 96];
        end
        9: begin
          // One gate state bit of one engine copy's state register. We flip it on a falling
          // edge, so exactly one rising edge samples it before the copy's next state replaces it.
          @(negedge u_gates.clk);
          u_gates.gen_port[0].u_gate.gen_copy[1].u_engine.state.gates[bit_index%8] =
              ~u_gates.gen_port[0].u_gate.gen_copy[1].u_engine.state.gates[bit_index%8];
          @(negedge u_gates.clk);
        end
        10: begin
          // One bit of one copy of the list store's read pipeline register (RAM request and read
          // tags), flipped on a falling edge like site 9
          @(negedge u_gates.clk);
          u_gates.u_store.u_read_pipe.gen_copy[2].u_copy.state[
              bit_index % u_gates.u_store.u_read_pipe.gen_copy[2].u_copy.WIDTH] =
              ~u_gates.u_store.u_read_pipe.gen_copy[2].u_copy.state[
              bit_index % u_gates.u_store.u_read_pipe.gen_copy[2].u_copy.WIDTH];
          @(negedge u_gates.clk);
        end
        HeadSite: begin
          // One bit of one waiting head word, flipped on a falling edge like site 9
          int queue;
          queue = (head_port % u_queue_mgr.NUM_PORTS) * mts_pkg::NumTc +
              head_class % mts_pkg::NumTc;
          @(negedge u_queue_mgr.clk);
          if (head_field != HeadValid) begin
            u_queue_mgr.u_heads.flip_head_bit(queue, head_bit(head_field, bit_index));
          end else begin
            case (bit_index % 3)
              0:
              u_queue_mgr.u_flags.gen_copy[0].u_copy.state[queue] =
                  ~u_queue_mgr.u_flags.gen_copy[0].u_copy.state[queue];
              1:
              u_queue_mgr.u_flags.gen_copy[1].u_copy.state[queue] =
                  ~u_queue_mgr.u_flags.gen_copy[1].u_copy.state[queue];
              default:
              u_queue_mgr.u_flags.gen_copy[2].u_copy.state[queue] =
                  ~u_queue_mgr.u_flags.gen_copy[2].u_copy.state[queue];
            endcase
          end
          @(negedge u_queue_mgr.clk);
        end
        default: found = 0;
      endcase
      ->done;
    end
  end
endmodule
