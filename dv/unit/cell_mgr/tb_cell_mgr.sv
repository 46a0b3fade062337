// Unit testbench of the cell manager, bus variant
module tb_cell_mgr;
  import mts_pkg::*;

  localparam int unsigned Ports = BusNumPorts;
  localparam int unsigned CellBytes = 64;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic alloc_req[Ports], alloc_first[Ports], alloc_ack[Ports], alloc_ok[Ports];
  mm_stream_e alloc_stream[Ports];
  // Every frame here is an express frame
  always_comb for (int port = 0; port < int'(Ports); port++) alloc_stream[port] = StreamExpress;
  logic alloc_deny_quota[Ports];
  logic [CellW-1:0] alloc_cell[Ports];
  logic admit_valid, admit_ready;
  logic [CellW-1:0] admit_head;
  frame_info_t admit_info;
  logic [3:0] admit_refcnt;
  logic free_valid, free_ready;
  logic [CellW-1:0] free_head, free_tail;
  logic [CellCntW-1:0] free_ncells;
  logic [PortW-1:0] free_port;
  logic fi_req[Ports], fi_ack[Ports], fi_valid[Ports];
  logic [CellW-1:0] fi_head[Ports];
  frame_info_t fi_data[Ports];
  logic lk_req[Ports], lk_ack[Ports], lk_valid[Ports];
  logic [CellW-1:0] lk_cell[Ports], lk_next[Ports];
  logic rel_valid[Ports], rel_ready[Ports];
  logic [CellW-1:0] rel_head[Ports];
  logic [CellW:0] cfg_quota[Ports];
  logic [CellW:0] cells_used[Ports];
  logic [CellW:0] free_cells;
  logic flush_req_ext;
  logic ingress_idle[Ports], egress_idle[Ports];
  logic admission_idle;
  logic flush_active, flush_clear, evt_flush;
  logic [CellW:0] evt_frames_lost;
  logic [2:0] evt_ecc_single, evt_ecc_double, inj_req, inj_double, inj_done;
  logic init_done;

  mts_cell_mgr #(
      .NUM_PORTS (Ports),
      .BUF_LANES (BusBufLanes),
      .CELL_WORDS(BusCellWords)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_req       (alloc_req),
      .alloc_first     (alloc_first),
      .alloc_stream    (alloc_stream),
      .alloc_ack       (alloc_ack),
      .alloc_ok        (alloc_ok),
      .alloc_deny_quota(alloc_deny_quota),
      .alloc_cell      (alloc_cell),
      .admit_valid     (admit_valid),
      .admit_ready     (admit_ready),
      .admit_head      (admit_head),
      .admit_info      (admit_info),
      .admit_refcnt    (admit_refcnt),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_head       (free_head),
      .free_tail       (free_tail),
      .free_ncells     (free_ncells),
      .free_port       (free_port),
      .fi_req          (fi_req),
      .fi_head         (fi_head),
      .fi_ack          (fi_ack),
      .fi_valid        (fi_valid),
      .fi_data         (fi_data),
      .lk_req          (lk_req),
      .lk_cell         (lk_cell),
      .lk_ack          (lk_ack),
      .lk_valid        (lk_valid),
      .lk_next         (lk_next),
      .rel_valid       (rel_valid),
      .rel_ready       (rel_ready),
      .rel_head        (rel_head),
      .cfg_quota       (cfg_quota),
      .cells_used      (cells_used),
      .free_cells      (free_cells),
      .flush_req_ext   (flush_req_ext),
      .ingress_idle    (ingress_idle),
      .egress_idle     (egress_idle),
      .admission_idle  (admission_idle),
      .flush_active    (flush_active),
      .flush_clear     (flush_clear),
      .evt_flush       (evt_flush),
      .evt_frames_lost (evt_frames_lost),
      .evt_ecc_single  (evt_ecc_single),
      .evt_ecc_double  (evt_ecc_double),
      .inj_req         (inj_req),
      .inj_double      (inj_double),
      .inj_done        (inj_done),
      .init_done       (init_done)
  );

  // Reference model: cells as a set, frames with their chains and counts
  typedef logic [CellW-1:0] chain_t[$];

  typedef struct {
    chain_t cells;
    int length;
    int port;
    int copies;
  } frame_t;

  bit owned[NumCells];
  int held[Ports];
  frame_t frames[int];
  int live_frames;
  int errors;
  bit stop;
  bit quiet;
  int frames_done, releases_done, quota_denials, full_denials, flushes;

  // Ingress: the frame under construction of each port
  chain_t building[Ports];
  int target[Ports];
  bit waiting[Ports];

  // Admission actions in order
  typedef struct {
    bit admit;
    int key;
  } action_t;
  action_t actions[$];

  // Egress: copies to send per port, by frame key
  int copies[Ports][$];
  int egress_step[Ports];
  int egress_index[Ports];
  logic [CellW-1:0] egress_cell[Ports];

  int next_key;
  int cycle;
  bit egress_pause;
  bit saturate;
  int passed_over[Ports];
  int longest_wait;

  // Cells given back in the last few cycles still count against the quota in the unit,
  // because its counter drops at the splice, which follows the release pipeline and may wait
  // in the splice queue behind other chains
  localparam int ReturnWindow = 40;
  int returned_cycle[Ports];
  int returned_cells[Ports];

  // Directed phases drive the ports themselves while the random traffic is off
  bit directed;


  task automatic clear_model();
    for (int index = 0; index < int'(NumCells); index++) owned[index] = 0;
    for (int port = 0; port < int'(Ports); port++) begin
      held[port] = 0;
      returned_cycle[port] = -100;
      returned_cells[port] = 0;
      building[port].delete();
      target[port]  = 0;
      waiting[port] = 0;
      copies[port].delete();
      egress_step[port] = 0;
    end
    frames.delete();
    actions.delete();
    live_frames = 0;
  endtask

  function automatic int model_free();
    int count;
    count = 0;
    for (int index = 0; index < int'(NumCells); index++) if (!owned[index]) count++;
    return count;
  endfunction

  function automatic int recently_returned();
    int total;
    total = 0;
    for (int port = 0; port < int'(Ports); port++)
    if (cycle - returned_cycle[port] <= ReturnWindow) total += returned_cells[port];
    return total;
  endfunction

  task automatic free_frame(int key);
    foreach (frames[key].cells[index]) owned[frames[key].cells[index]] = 0;
    held[frames[key].port] -= frames[key].cells.size();
    if (cycle - returned_cycle[frames[key].port] > ReturnWindow)
      returned_cells[frames[key].port] = 0;
    returned_cycle[frames[key].port] = cycle;
    returned_cells[frames[key].port] += frames[key].cells.size();
    frames.delete(key);
  endtask

  initial begin
    errors = 0;
    longest_wait = 0;
    next_key = 0;
    frames_done = 0;
    releases_done = 0;
    quota_denials = 0;
    full_denials = 0;
    flushes = 0;
    cycle = 0;
    stop = 0;
    quiet = 0;
    egress_pause = 0;
    saturate = 0;
    directed = 0;
    clear_model();
    for (int port = 0; port < int'(Ports); port++)
    cfg_quota[port] = port == 3 ? (CellW + 1)'(40) : (CellW + 1)'(300);
  end

  // Idle reports go low while a flush holds the units off
  int idle_hold;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear_model();
      for (int port = 0; port < int'(Ports); port++) begin
        alloc_req[port] <= 1'b0;
        alloc_first[port] <= 1'b0;
        fi_req[port] <= 1'b0;
        lk_req[port] <= 1'b0;
        rel_valid[port] <= 1'b0;
        ingress_idle[port] <= 1'b1;
        egress_idle[port] <= 1'b1;
      end
      admit_valid <= 1'b0;
      free_valid <= 1'b0;
      admission_idle <= 1'b1;
      flush_req_ext <= 1'b0;
      inj_req <= '0;
      inj_double <= '0;
      idle_hold = 0;
    end else begin
      // Flush seen: everything in flight is dropped, idle held off for a while
      if (evt_flush && !directed) begin
        // Last releases taken in the five cycles before the flush, still in the release
        // pipeline, count as lost in the unit
        if (evt_frames_lost < (CellW + 1)'(live_frames) ||
            evt_frames_lost > (CellW + 1)'(live_frames + 5)) begin
          $error("frames lost %0d, model %0d", evt_frames_lost, live_frames);
          errors++;
        end
        idle_hold = $urandom_range(30, 300);
      end
      if (flush_clear) begin
        clear_model();
        flushes++;
      end
      if (flush_active && !directed) begin
        for (int port = 0; port < int'(Ports); port++) begin
          alloc_req[port] <= alloc_req[port] && !alloc_ack[port];
          fi_req[port] <= fi_req[port] && !fi_ack[port];
          lk_req[port] <= lk_req[port] && !lk_ack[port];
          rel_valid[port] <= rel_valid[port] && !rel_ready[port];
          building[port].delete();
          copies[port].delete();
          egress_step[port] = 0;
          waiting[port] = 0;
          ingress_idle[port] <= idle_hold == 0 && !(alloc_req[port] && !alloc_ack[port]);
          egress_idle[port]  <= idle_hold == 0;
        end
        admit_valid <= admit_valid && !admit_ready;
        free_valid  <= free_valid && !free_ready;
        actions.delete();
        admission_idle <= idle_hold == 0 && !(admit_valid && !admit_ready) &&
            !(free_valid && !free_ready);
        if (idle_hold > 0) idle_hold--;
      end else if (!directed) begin
        for (int port = 0; port < int'(Ports); port++) begin
          ingress_idle[port] <= 1'b1;
          egress_idle[port]  <= 1'b1;
        end
        admission_idle <= 1'b1;

        // Ingress: allocate cells for frames of random length
        for (int port = 0; port < int'(Ports); port++) begin
          if (alloc_req[port] && alloc_ack[port]) begin
            alloc_req[port] <= 1'b0;
            waiting[port] = 0;
            if (alloc_ok[port]) begin
              if (owned[alloc_cell[port]]) begin
                $error("cell %0d allocated while held", alloc_cell[port]);
                errors++;
              end
              owned[alloc_cell[port]] = 1;
              held[port]++;
              building[port].push_back(alloc_cell[port]);
            end else begin
              if (alloc_deny_quota[port]) begin
                quota_denials++;
                if (held[port] + (cycle - returned_cycle[port] <= ReturnWindow ? returned_cells[port] : 0) <
                    int'(cfg_quota[port])) begin
                  $error("port %0d denied on quota holding %0d", port, held[port]);
                  errors++;
                end
              end else begin
                full_denials++;
                if (init_done && model_free() > recently_returned()) begin
                  $error("port %0d denied as full with %0d cells free", port, model_free());
                  errors++;
                end
              end
              // Truncated frame: its cells go back through admission
              if (building[port].size() > 0) begin
                frame_t  frame;
                action_t action;
                frame.cells = building[port];
                frame.length = building[port].size() * CellBytes;
                frame.port = port;
                frame.copies = 0;
                frames[next_key] = frame;
                action.admit = 0;
                action.key = next_key++;
                actions.push_back(action);
              end
              building[port].delete();
              target[port] = 0;
            end
          end
          if (!waiting[port] && init_done && !stop && target[port] == 0 && (saturate || $urandom_range(
                  0, 20
              ) == 0))
            target[port] = $urandom_range(0, 3) == 0 ? $urandom_range(9, 32) : $urandom_range(1, 4);
          if (!waiting[port] && target[port] > 0) begin
            if (building[port].size() < target[port]) begin
              if (saturate || $urandom_range(0, 3) == 0) begin
                alloc_req[port]   <= 1'b1;
                alloc_first[port] <= building[port].size() == 0;
                waiting[port] = 1;
              end
            end else begin
              frame_t  frame;
              action_t action;
              frame.cells  = building[port];
              frame.length = (target[port] - 1) * CellBytes + $urandom_range(1, CellBytes);
              if (frame.length < MinFrameBytes) frame.length = MinFrameBytes;
              if (frame.length > MaxRxFrameBytes) frame.length = MaxRxFrameBytes;
              frame.port = port;
              frame.copies = $urandom_range(1, 7);
              frames[next_key] = frame;
              action.admit = $urandom_range(0, 9) != 0;
              action.key = next_key++;
              actions.push_back(action);
              building[port].delete();
              target[port] = 0;
            end
          end
        end

        // Admission: admit or free, one action at a time
        if (admit_valid && admit_ready) begin
          int key;
          key = actions[0].key;
          void'(actions.pop_front());
          admit_valid <= 1'b0;
          live_frames++;
          // Copies go to random egress ports, in any order
          for (int copy = 0; copy < frames[key].copies; copy++)
          copies[$urandom_range(0, Ports-1)].push_back(key);
        end
        if (free_valid && free_ready) begin
          int key;
          key = actions[0].key;
          void'(actions.pop_front());
          free_valid <= 1'b0;
          free_frame(key);
        end
        if (!admit_valid && !free_valid && !(admit_valid && admit_ready) &&
            !(free_valid && free_ready) && actions.size() > 0 && $urandom_range(
                0, 2
            ) == 0) begin
          frame_t frame;
          frame = frames[actions[0].key];
          if (actions[0].admit) begin
            frame_info_t info;
            info = '0;
            info.length = LenW'(frame.length);
            info.tail = frame.cells[$];
            info.port = PortW'(frame.port);
            info.seq = SeqW'(actions[0].key);
            info.res_stamp = ResStampW'(actions[0].key * 7919);
            admit_valid  <= 1'b1;
            admit_head   <= frame.cells[0];
            admit_info   <= info;
            admit_refcnt <= 4'(frame.copies);
          end else begin
            free_valid  <= 1'b1;
            free_head   <= frame.cells[0];
            free_tail   <= frame.cells[$];
            free_ncells <= CellCntW'(frame.cells.size());
            free_port   <= PortW'(frame.port);
          end
        end

        // Egress: frame info, walk the chain, release
        for (int port = 0; port < int'(Ports); port++) begin
          int key;
          if (copies[port].size() > 0) key = copies[port][0];
          unique case (egress_step[port])
            0: begin
              if (copies[port].size() > 0 && !egress_pause && $urandom_range(0, 3) == 0) begin
                // Take a random copy first, so releases come in random order
                int pick;
                pick = $urandom_range(0, copies[port].size() - 1);
                key  = copies[port][pick];
                copies[port].delete(pick);
                copies[port].push_front(key);
                fi_req[port]  <= 1'b1;
                fi_head[port] <= frames[key].cells[0];
                egress_step[port] = 1;
              end
            end
            1: begin
              if (fi_ack[port]) fi_req[port] <= 1'b0;
              if (fi_valid[port]) begin
                if (fi_data[port].tail != frames[key].cells[$] ||
                    fi_data[port].length != LenW'(frames[key].length) ||
                    fi_data[port].seq != SeqW'(key)) begin
                  $error("port %0d: frame info of %0d is %p", port, frames[key].cells[0],
                         fi_data[port]);
                  errors++;
                end
                egress_index[port] = 0;
                egress_step[port]  = 2;
              end
            end
            2: begin
              if (egress_index[port] + 1 >= frames[key].cells.size()) begin
                rel_valid[port] <= 1'b1;
                rel_head[port]  <= frames[key].cells[0];
                egress_step[port] = 4;
              end else if ($urandom_range(0, 1) == 0) begin
                lk_req[port]  <= 1'b1;
                lk_cell[port] <= frames[key].cells[egress_index[port]];
                egress_step[port] = 3;
              end
            end
            3: begin
              if (lk_ack[port]) lk_req[port] <= 1'b0;
              if (lk_valid[port]) begin
                if (lk_next[port] != frames[key].cells[egress_index[port]+1]) begin
                  $error("port %0d: link of %0d is %0d, model %0d", port,
                         frames[key].cells[egress_index[port]], lk_next[port],
                         frames[key].cells[egress_index[port]+1]);
                  errors++;
                end
                egress_index[port]++;
                egress_step[port] = 2;
              end
            end
            4: begin
              if (rel_ready[port]) begin
                rel_valid[port] <= 1'b0;
                void'(copies[port].pop_front());
                frames[key].copies--;
                releases_done++;
                if (frames[key].copies == 0) begin
                  free_frame(key);
                  live_frames--;
                  frames_done++;
                end
                egress_step[port] = 0;
              end
            end
            default: egress_step[port] = 0;
          endcase
        end
      end

      // Error injection, held until done
      for (int ram = 0; ram < 3; ram++) begin
        if (inj_done[ram]) inj_req[ram] <= 1'b0;
      end
    end
  end

  task automatic inject(int ram, bit double_bit);
    @(posedge clk);
    inj_req[ram] <= 1'b1;
    inj_double[ram] <= double_bit;
    @(posedge clk);
    while (!inj_done[ram]) @(posedge clk);
  endtask

  task automatic expect_flush(int ram);
    int waited;
    waited = 0;
    while (!flush_active && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!flush_active) $fatal(1, "no flush after a double-bit error in RAM %0d", ram);
    while (flush_active) @(posedge clk);
    if (free_cells != (CellW + 1)'(NumCells))
      $fatal(1, "free count %0d after the flush", free_cells);
  endtask

  // Round-robin allocation: a port that keeps its request is granted within NUM_PORTS grants
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < int'(Ports); port++) passed_over[port] = 0;
    end else begin
      for (int port = 0; port < int'(Ports); port++) begin
        if (!alloc_req[port] || alloc_ack[port]) passed_over[port] = 0;
        else begin
          for (int other = 0; other < int'(Ports); other++)
          if (alloc_req[other] && alloc_ack[other]) passed_over[port]++;
          if (passed_over[port] > longest_wait) longest_wait = passed_over[port];
          if (passed_over[port] >= int'(Ports)) begin
            $error("port %0d passed over by %0d grants", port, passed_over[port]);
            errors++;
          end
        end
      end
    end
  end


  // Return timing: a release or free that the intake takes is spliced within SpliceMax cycles.
  // While one waits at the intake, every cycle takes another operation, except at most
  // StallMax cycles in which the splice queue has no room.
  localparam int SpliceMax = 29;
  localparam int StallMax = 18;
  int taken_cycle[int];
  int takes;
  int offer_cycle[Ports];
  int offer_takes[Ports];
  bit offer_open [Ports];
  int longest_splice, longest_stall;
  int ecc_single_count[3], ecc_double_count[3];
  int flushes_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_cycle.delete();
      takes = 0;
      for (int port = 0; port < int'(Ports); port++) offer_open[port] = 0;
    end else begin
      bit taken;
      taken = admit_valid && admit_ready || free_valid && free_ready;
      if (free_valid && free_ready && !flush_active) taken_cycle[int'(free_head)] = cycle;
      for (int port = 0; port < int'(Ports); port++) begin
        if (rel_valid[port] && !offer_open[port]) begin
          offer_open[port]  = 1;
          offer_cycle[port] = cycle;
          offer_takes[port] = takes;
        end
        if (rel_valid[port] && rel_ready[port]) begin
          int stall;
          taken = 1;
          offer_open[port] = 0;
          stall = cycle - offer_cycle[port] - (takes - offer_takes[port]);
          if (!flush_active && init_done) begin
            taken_cycle[int'(rel_head[port])] = cycle;
            if (stall > longest_stall) longest_stall = stall;
            if (stall > StallMax) begin
              $error("release of port %0d waited %0d cycles in which nothing was taken", port,
                     stall);
              errors++;
            end
          end
        end
      end
      if (taken) takes++;
      if (flush_clear) taken_cycle.delete();
      // A routed netlist has no pool to look into, so the splice delay goes unchecked there
`ifndef MTS_NETLIST
      if (dut.u_pool.splice_issue && taken_cycle.exists(int'(dut.u_pool.splice_head))) begin
        int delay;
        delay = cycle - taken_cycle[int'(dut.u_pool.splice_head)];
        if (delay > longest_splice) longest_splice = delay;
        if (delay > SpliceMax) begin
          $error("chain of %0d spliced %0d cycles after it was taken", dut.u_pool.splice_head,
                 delay);
          errors++;
        end
        taken_cycle.delete(int'(dut.u_pool.splice_head));
      end
`endif
      if (evt_flush) flushes_seen++;
      for (int ram = 0; ram < 3; ram++) begin
        if (evt_ecc_single[ram]) ecc_single_count[ram]++;
        if (evt_ecc_double[ram]) ecc_double_count[ram]++;
      end
    end
  end

  // Directed traffic: frames built and admitted by hand, then released or freed back to back
  typedef struct {
    chain_t cells;
    int port;
  } built_t;

  int offered_cycles;
  int taken_cycles;

  task automatic build_frame(input int port, input int ncells, output built_t frame);
    frame.cells.delete();
    frame.port = port;
    for (int index = 0; index < ncells; index++) begin
      alloc_req[port]   <= 1'b1;
      alloc_first[port] <= index == 0;
      @(posedge clk);
      while (!alloc_ack[port]) @(posedge clk);
      if (!alloc_ok[port]) $fatal(1, "directed allocation on port %0d refused", port);
      frame.cells.push_back(alloc_cell[port]);
      alloc_req[port] <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic admit_frame(input built_t frame, input int copies);
    frame_info_t info;
    info = '0;
    info.length = LenW'(frame.cells.size() * CellBytes);
    info.tail = frame.cells[$];
    info.port = PortW'(frame.port);
    admit_valid  <= 1'b1;
    admit_head   <= frame.cells[0];
    admit_info   <= info;
    admit_refcnt <= 4'(copies);
    @(posedge clk);
    while (!admit_ready) @(posedge clk);
    admit_valid <= 1'b0;
  endtask

  // Every port offers its releases in every cycle until they are taken. Frees are offered in
  // every cycle, or with interleave only in every other one, so a release is taken in between.
  // A cycle that offers anything must take one operation.
  task automatic drive(ref logic [CellW-1:0] heads[Ports][$], ref built_t drops[$],
                       input bit interleave);
    bit pending;
    bit gap;
    gap = 0;
    pending = 1;
    while (pending) begin
      for (int port = 0; port < int'(Ports); port++) begin
        rel_valid[port] <= heads[port].size() > 0;
        if (heads[port].size() > 0) rel_head[port] <= heads[port][0];
      end
      free_valid <= drops.size() > 0 && !gap;
      if (drops.size() > 0) begin
        free_head   <= drops[0].cells[0];
        free_tail   <= drops[0].cells[$];
        free_ncells <= CellCntW'(drops[0].cells.size());
        free_port   <= PortW'(drops[0].port);
      end
      @(posedge clk);
      pending = 0;
      begin
        bit offered;
        bit taken;
        offered = free_valid;
        taken   = free_valid && free_ready;
        for (int port = 0; port < int'(Ports); port++) begin
          offered = offered || rel_valid[port];
          if (rel_valid[port] && rel_ready[port]) begin
            if (taken) begin
              $error("two operations taken in one cycle");
              errors++;
            end
            taken = 1;
            void'(heads[port].pop_front());
          end
        end
        if (free_valid && free_ready) void'(drops.pop_front());
        gap = interleave && free_valid && free_ready;
        if (offered) offered_cycles++;
        if (taken) taken_cycles++;
      end
      for (int port = 0; port < int'(Ports); port++) if (heads[port].size() > 0) pending = 1;
      if (drops.size() > 0) pending = 1;
    end
    for (int port = 0; port < int'(Ports); port++) rel_valid[port] <= 1'b0;
    free_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_free(input int count, input string what);
    repeat (40) @(posedge clk);
    if (free_cells != (CellW + 1)'(count)) begin
      $error("%s: %0d cells free, expected %0d", what, free_cells, count);
      errors++;
    end
  endtask

  // The init walk links every cell to the next and the list starts at cell 0. The pool holds
  // four cells, so until a chain comes back the k-th cell granted is below k + 4.
  task automatic check_fresh_list(input string when);
    logic [CellW-1:0] heads[Ports][$];
    built_t drops[$];
    built_t frame;

    build_frame(0, 12, frame);
    foreach (frame.cells[index]) begin
      if (int'(frame.cells[index]) >= index + 4) begin
        $error("%s: cell %0d granted as number %0d", when, frame.cells[index], index);
        errors++;
      end
    end
    drops.push_back(frame);
    drive(heads, drops, 0);
    expect_free(NumCells, when);
  endtask


  // Two releases of one head, the second taken exactly gap cycles after the first
  task automatic release_apart(input logic [CellW-1:0] head, input int gap, input int first,
                               input int second);
    rel_valid[first] <= 1'b1;
    rel_head[first]  <= head;
    @(posedge clk);
    while (!rel_ready[first]) @(posedge clk);
    rel_valid[first] <= 1'b0;
    repeat (gap - 1) @(posedge clk);
    rel_valid[second] <= 1'b1;
    rel_head[second]  <= head;
    @(posedge clk);
    if (!rel_ready[second]) begin
      $error("second release of %0d not taken %0d cycles after the first", head, gap);
      errors++;
    end
    rel_valid[second] <= 1'b0;
  endtask

  task automatic release_one(input logic [CellW-1:0] head, input int port);
    rel_valid[port] <= 1'b1;
    rel_head[port]  <= head;
    @(posedge clk);
    while (!rel_ready[port]) @(posedge clk);
    rel_valid[port] <= 1'b0;
  endtask

  task automatic free_chain(input logic [CellW-1:0] head, input logic [CellW-1:0] tail,
                            input int ncells, input int port);
    free_valid  <= 1'b1;
    free_head   <= head;
    free_tail   <= tail;
    free_ncells <= CellCntW'(ncells);
    free_port   <= PortW'(port);
    @(posedge clk);
    while (!free_ready) @(posedge clk);
    free_valid <= 1'b0;
  endtask

  // Frees back to back, one per cycle. The valid is dropped once after the last free, because
  // the coverage simulator commits a drop and the next raise of one time step in source order,
  // not in the order they ran, and would lose the raise.
  task automatic free_chains(input built_t chains[$]);
    foreach (chains[index]) begin
      free_valid  <= 1'b1;
      free_head   <= chains[index].cells[0];
      free_tail   <= chains[index].cells[$];
      free_ncells <= CellCntW'(chains[index].cells.size());
      free_port   <= PortW'(chains[index].port);
      @(posedge clk);
      while (!free_ready) @(posedge clk);
    end
    free_valid <= 1'b0;
  endtask

  task automatic start_flush();
    flush_req_ext <= 1'b1;
    @(posedge clk);
    flush_req_ext <= 1'b0;
    wait (flush_active);
    @(posedge clk);
  endtask

  task automatic expect_no_flush(input string what);
    if (flushes_seen != 0) begin
      $error("%s: %0d flushes", what, flushes_seen);
      errors++;
    end
  endtask

  // Count RAM errors: an armed error goes into the next admit's word, which the frame's first
  // release reads, even when its releases come two cycles apart. A read that forwarding
  // replaces ignores the error of the word it read.
  task automatic count_error_phases();
    built_t frame;
    built_t other;
    int base;
    int doubles;
    int singles;

    // Armed after the admit: the releases of the frame leave the error armed
    base = int'(free_cells);
    build_frame(0, 2, frame);
    admit_frame(frame, 2);
    repeat (10) @(posedge clk);
    inj_double[2] <= 1'b1;
    inj_req[2] <= 1'b1;
    repeat (10) @(posedge clk);
    flushes_seen = 0;
    release_apart(frame.cells[0], 2, 1, 2);
    expect_free(base, "frame released two cycles apart with an error armed");
    expect_no_flush("releases with an error armed");
    if (!inj_req[2]) begin
      $error("count error taken by a write other than an admit");
      errors++;
    end

    // The next admit takes it, and its first release finds it and starts a flush
    doubles = ecc_double_count[2];
    build_frame(3, 1, other);
    admit_frame(other, 1);
    repeat (10) @(posedge clk);
    if (inj_req[2]) begin
      $error("count error not taken by the admit");
      errors++;
    end
    release_one(other.cells[0], 4);
    repeat (10) @(posedge clk);
    if (ecc_double_count[2] != doubles + 1 || flushes_seen != 1) begin
      $error("injected count error: %0d uncorrectable reads, %0d flushes",
             ecc_double_count[2] - doubles, flushes_seen);
      errors++;
    end
    wait (!flush_active);
    expect_free(NumCells, "flush after the injected count error");

    // Armed during a flush: the rebuild's zero words do not take it
    singles = ecc_single_count[2];
    start_flush();
    inj_double[2] <= 1'b0;
    inj_req[2] <= 1'b1;
    wait (!flush_active);
    repeat (10) @(posedge clk);
    if (!inj_req[2]) begin
      $error("count error armed during a flush taken by the rebuild");
      errors++;
    end
    build_frame(5, 1, other);
    admit_frame(other, 2);
    repeat (10) @(posedge clk);
    flushes_seen = 0;
    release_apart(other.cells[0], 1, 6, 7);
    expect_free(NumCells, "frame with a corrected count error");
    if (ecc_single_count[2] != singles + 1) begin
      $error("count error armed during a flush corrected %0d times", ecc_single_count[2] - singles);
      errors++;
    end
    expect_no_flush("single-bit count error");

    // The bit flips below go into the count RAM's own model, which a routed netlist hides
`ifndef MTS_NETLIST
    // A double-bit error in a word that forwarding replaces is neither counted nor acted on
    doubles = ecc_double_count[2];
    singles = ecc_single_count[2];
    base = int'(free_cells);
    build_frame(4, 1, frame);
    admit_frame(frame, 3);
    repeat (10) @(posedge clk);
    rel_valid[0] <= 1'b1;
    rel_head[0]  <= frame.cells[0];
    @(posedge clk);
    while (!rel_ready[0]) @(posedge clk);
    rel_valid[0] <= 1'b0;
    rel_valid[1] <= 1'b1;
    rel_head[1]  <= frame.cells[0];
    @(posedge clk);
    rel_valid[1] <= 1'b0;
    if (!rel_ready[1]) begin
      $error("second release not taken in the cycle after the first");
      errors++;
    end
    @(negedge clk);
    dut.u_count.flip_bit(int'(frame.cells[0]), 0);
    dut.u_count.flip_bit(int'(frame.cells[0]), 1);
    repeat (20) @(posedge clk);
    release_one(frame.cells[0], 2);
    expect_free(base, "frame with an error in a replaced count word");
    expect_no_flush("error in a replaced count word");
    if (ecc_double_count[2] != doubles || ecc_single_count[2] != singles) begin
      $error("replaced count word counted as an error");
      errors++;
    end

    // A release taken during a flush is dropped and reads nothing
    doubles = ecc_double_count[2];
    build_frame(2, 2, frame);
    admit_frame(frame, 1);
    repeat (10) @(posedge clk);
    dut.u_count.flip_bit(int'(frame.cells[0]), 0);
    dut.u_count.flip_bit(int'(frame.cells[0]), 1);
    start_flush();
    rel_valid[3] <= 1'b1;
    rel_head[3]  <= frame.cells[0];
    @(posedge clk);
    rel_valid[3] <= 1'b0;
    if (!rel_ready[3]) begin
      $error("release offered during a flush not taken at once");
      errors++;
    end
    wait (!flush_active);
    repeat (10) @(posedge clk);
    if (ecc_double_count[2] != doubles) begin
      $error("release dropped during a flush read its count word");
      errors++;
    end
    expect_free(NumCells, "release dropped during a flush");
`endif
  endtask

`ifndef MTS_NETLIST
  // Everything offered during the rebuild is taken in the cycle it comes and dropped
  task automatic offers_during_flush();
    built_t dropped;
    built_t admitted;

    build_frame(5, 3, dropped);
    build_frame(6, 2, admitted);
    flush_req_ext <= 1'b1;
    @(posedge clk);
    flush_req_ext <= 1'b0;
    wait (dut.seq_active);
    @(posedge clk);
    free_valid   <= 1'b1;
    free_head    <= dropped.cells[0];
    free_tail    <= dropped.cells[$];
    free_ncells  <= CellCntW'(dropped.cells.size());
    free_port    <= PortW'(5);
    admit_valid  <= 1'b1;
    admit_head   <= admitted.cells[0];
    admit_info   <= '0;
    admit_refcnt <= 4'(Ports - 1);
    for (int port = 0; port < int'(Ports); port++) begin
      rel_valid[port] <= 1'b1;
      rel_head[port]  <= admitted.cells[0];
    end
    @(posedge clk);
    if (!free_ready || !admit_ready) begin
      $error("free or admit offered during the rebuild not taken at once");
      errors++;
    end
    for (int port = 0; port < int'(Ports); port++) begin
      if (!rel_ready[port]) begin
        $error("release of port %0d offered during the rebuild not taken at once", port);
        errors++;
      end
      rel_valid[port] <= 1'b0;
    end
    free_valid  <= 1'b0;
    admit_valid <= 1'b0;
    wait (!flush_active);
    @(posedge clk);
    expect_free(NumCells, "offers during the rebuild");
    check_fresh_list("after offers during the rebuild");
  endtask
`endif

  // A frame that gets no cell raises no free, and a free of no cells is dropped whatever its
  // head and tail say
  task automatic frames_without_cells();
    built_t held_frames[$];
    built_t frame;
    bit seen[NumCells];

    cfg_quota[6] <= '0;
    @(posedge clk);
    @(posedge clk);
    alloc_req[6]   <= 1'b1;
    alloc_first[6] <= 1'b1;
    @(posedge clk);
    while (!alloc_ack[6]) @(posedge clk);
    alloc_req[6] <= 1'b0;
    if (alloc_ok[6] || !alloc_deny_quota[6]) begin
      $error("first cell of a port with a quota of 0 not denied on quota");
      errors++;
    end
    build_frame(0, 3, frame);
    free_chain(frame.cells[0], frame.cells[$], 0, 6);
    expect_free(NumCells - 3, "free of no cells on a port with a quota of 0");
    if (cells_used[6] != '0) begin
      $error("port with a quota of 0 holds %0d cells", cells_used[6]);
      errors++;
    end
    free_chain(frame.cells[0], frame.cells[$], 3, 0);
    expect_free(NumCells, "frame freed after a free of no cells");
    cfg_quota[6] <= (CellW + 1)'(NumCells);

    // Empty buffer: a first cell is denied as full, and a free of no cells names a held frame
    for (int index = 0; index < int'(NumCells) / 32; index++) begin
      build_frame(index % 2, 32, frame);
      held_frames.push_back(frame);
    end
    if (free_cells != '0) begin
      $error("%0d cells free with every cell held", free_cells);
      errors++;
    end
    alloc_req[1]   <= 1'b1;
    alloc_first[1] <= 1'b1;
    @(posedge clk);
    while (!alloc_ack[1]) @(posedge clk);
    alloc_req[1] <= 1'b0;
    if (alloc_ok[1] || alloc_deny_quota[1]) begin
      $error("first cell on a full buffer not denied as full");
      errors++;
    end
    free_chain(held_frames[3].cells[0], held_frames[3].cells[$], 0, 1);
    expect_free(0, "free of no cells on a full buffer");
    free_chains(held_frames);
    expect_free(NumCells, "every frame freed");

    // Every cell is granted once when the buffer is filled again
    held_frames.delete();
    for (int index = 0; index < int'(NumCells) / 32; index++) begin
      build_frame(index % 2, 32, frame);
      foreach (frame.cells[slot]) begin
        if (seen[frame.cells[slot]]) begin
          $error("cell %0d granted twice", frame.cells[slot]);
          errors++;
        end
        seen[frame.cells[slot]] = 1;
      end
      held_frames.push_back(frame);
    end
    free_chains(held_frames);
    expect_free(NumCells, "buffer refilled and freed");
  endtask

  // A quota change applies to the cell requests answered from the cycle after it
  task automatic quota_timing();
    built_t frame;

    build_frame(7, 2, frame);
    repeat (20) @(posedge clk);
    cfg_quota[7]   <= 2;
    alloc_req[7]   <= 1'b1;
    alloc_first[7] <= 1'b0;
    @(posedge clk);
    if (!alloc_ack[7] || !alloc_ok[7]) begin
      $error("request in the cycle of a quota cut not served with the old quota");
      errors++;
    end
    frame.cells.push_back(alloc_cell[7]);
    @(posedge clk);
    if (!alloc_ack[7] || alloc_ok[7] || !alloc_deny_quota[7]) begin
      $error("request in the cycle after a quota cut not denied");
      errors++;
    end
    alloc_req[7] <= 1'b0;
    @(posedge clk);
    cfg_quota[7] <= 4;
    alloc_req[7] <= 1'b1;
    @(posedge clk);
    if (!alloc_ack[7] || alloc_ok[7]) begin
      $error("request in the cycle of a quota raise not denied with the old quota");
      errors++;
    end
    @(posedge clk);
    if (!alloc_ack[7] || !alloc_ok[7]) begin
      $error("request in the cycle after a quota raise not served");
      errors++;
    end
    frame.cells.push_back(alloc_cell[7]);
    alloc_req[7] <= 1'b0;
    @(posedge clk);
    cfg_quota[7] <= (CellW + 1)'(NumCells);
    expect_free(NumCells - 4, "quota steps");
    if (cells_used[7] != 4) begin
      $error("port 7 holds %0d cells, expected 4", cells_used[7]);
      errors++;
    end
    free_chain(frame.cells[0], frame.cells[$], 4, 7);
    expect_free(NumCells, "quota steps freed");
  endtask

  // Releases and frees in every cycle while four ports take a cell in every cycle, so refills and
  // allocation link writes hold the splice queue
  task automatic splice_under_allocation();
    localparam int Growers = 4;
    localparam int ChainCells = 60;
    logic [CellW-1:0] heads[Ports][$];
    built_t drops[$];
    built_t grown[$];
    built_t current[Growers];
    built_t frame;
    int base;
    bit drive_done;

    base = int'(free_cells);
    for (int index = 0; index < 16; index++) begin
      build_frame(index % Ports, $urandom_range(1, 3), frame);
      admit_frame(frame, Ports - 1);
      for (int port = 0; port < int'(Ports); port++)
      if (port != index % Ports) heads[port].push_back(frame.cells[0]);
    end
    for (int index = 0; index < 48; index++) begin
      build_frame(index % Ports, $urandom_range(1, 2), frame);
      drops.push_back(frame);
    end
    drive_done = 0;
    fork
      begin
        drive(heads, drops, 0);
        drive_done = 1;
      end
      begin
        bit waiting_grant[Growers];
        bit any_waiting;
        any_waiting = 0;
        while (!drive_done || any_waiting) begin
          for (int grower = 0; grower < Growers; grower++) begin
            if (!drive_done) waiting_grant[grower] = 1;
            alloc_req[Ports-Growers+grower]   <= waiting_grant[grower];
            alloc_first[Ports-Growers+grower] <= current[grower].cells.size() == 0;
          end
          @(posedge clk);
          any_waiting = 0;
          for (int grower = 0; grower < Growers; grower++) begin
            int port;
            port = Ports - Growers + grower;
            if (alloc_req[port] && alloc_ack[port]) begin
              waiting_grant[grower] = 0;
              if (alloc_ok[port]) begin
                current[grower].cells.push_back(alloc_cell[port]);
                current[grower].port = port;
                if (current[grower].cells.size() == ChainCells) begin
                  grown.push_back(current[grower]);
                  current[grower].cells.delete();
                end
              end
            end
            if (waiting_grant[grower]) any_waiting = 1;
          end
        end
        for (int grower = 0; grower < Growers; grower++) begin
          alloc_req[Ports-Growers+grower] <= 1'b0;
          if (current[grower].cells.size() > 0) grown.push_back(current[grower]);
        end
        @(posedge clk);
      end
    join
    free_chains(grown);
    expect_free(base, "splices under allocation");
  endtask

`ifndef MTS_NETLIST
  // One copy of the flush sequence's init_done, seq_active or state bits flipped while idle. The
  // vote must hide it: INIT_DONE stays set, no flush or walk starts, and a later flush still runs.
  localparam int InitDoneBit = 3;
  localparam int SeqActiveBit = 2;
  localparam int StateHighBit = 1;

  task automatic flip_control(input int copy, input int index);
    @(negedge clk);
    case (copy)
      0:
      dut.u_flush.u_control.gen_copy[0].u_copy.state[index] =
          ~dut.u_flush.u_control.gen_copy[0].u_copy.state[index];
      1:
      dut.u_flush.u_control.gen_copy[1].u_copy.state[index] =
          ~dut.u_flush.u_control.gen_copy[1].u_copy.state[index];
      default:
      dut.u_flush.u_control.gen_copy[2].u_copy.state[index] =
          ~dut.u_flush.u_control.gen_copy[2].u_copy.state[index];
    endcase
  endtask

  task automatic control_flip(input string what, input int copy, input int index);
    flip_control(copy, index);
    repeat (20) begin
      @(posedge clk);
      #0;
      if (!init_done || flush_active || dut.u_flush.seq_active || flush_clear) begin
        $error("%s: init_done %b, flush_active %b, seq_active %b, flush_clear %b", what, init_done,
               flush_active, dut.u_flush.seq_active, flush_clear);
        errors++;
      end
    end
    if (dut.u_flush.control_mismatch) begin
      $error("%s: copies still differ", what);
      errors++;
    end
  endtask

  task automatic control_flips();
    control_flip("init_done cleared in copy 1", 1, InitDoneBit);
    control_flip("seq_active set in copy 2", 2, SeqActiveBit);
    // Idle to the rebuild state
    control_flip("state of copy 0 set to the rebuild", 0, StateHighBit);
    start_flush();
    wait (!flush_active);
    @(posedge clk);
    expect_free(NumCells, "flush after the flips of the sequence state");
  endtask
`endif

  task automatic directed_phases();
    logic [CellW-1:0] heads[Ports][$];
    built_t drops[$];
    built_t frames_built[$];
    built_t frame;
    int base;

    directed = 1;
    for (int port = 0; port < int'(Ports); port++) cfg_quota[port] = (CellW + 1)'(NumCells);
    repeat (10) @(posedge clk);

    // Cell order of a new free list, after a reset and after a flush
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);
    check_fresh_list("after reset");
    flush_req_ext <= 1'b1;
    @(posedge clk);
    flush_req_ext <= 1'b0;
    wait (flush_active);
    wait (!flush_active);
    @(posedge clk);
    check_fresh_list("after a flush");

    // Copies of one frame back to back: six of its seven releases leave it held, the last
    // frees it
    for (int ingress = 0; ingress < int'(Ports); ingress++) begin
      int last_port;
      build_frame(ingress, $urandom_range(1, 4), frame);
      admit_frame(frame, Ports - 1);
      base = int'(free_cells);
      last_port = (ingress + 1 + $urandom_range(0, Ports - 2)) % Ports;
      for (int port = 0; port < int'(Ports); port++)
      if (port != ingress && port != last_port) heads[port].push_back(frame.cells[0]);
      drive(heads, drops, 0);
      expect_free(base, $sformatf("frame of port %0d after six of seven releases", ingress));
      heads[last_port].push_back(frame.cells[0]);
      drive(heads, drops, 0);
      expect_free(base + frame.cells.size(), $sformatf(
                  "frame of port %0d after its last release", ingress));
    end

    // Every port at once: each releases its copy of every frame but its own
    offered_cycles = 0;
    taken_cycles = 0;
    base = int'(free_cells);
    frames_built.delete();
    for (int ingress = 0; ingress < int'(Ports); ingress++) begin
      build_frame(ingress, $urandom_range(1, 4), frame);
      admit_frame(frame, Ports - 1);
      frames_built.push_back(frame);
    end
    for (int index = 0; index < int'(Ports); index++)
      for (int port = 0; port < int'(Ports); port++)
        if (port != index) heads[port].push_back(frames_built[index].cells[0]);
    drive(heads, drops, 0);
    expect_free(base, "frames released from every port");
    $display("releases from every port: %0d taken in %0d cycles with releases waiting",
             taken_cycles, offered_cycles);
    if (taken_cycles != offered_cycles || taken_cycles != int'(Ports * (Ports - 1))) begin
      $error("release throughput below one per cycle");
      errors++;
    end

    // Frees of dropped frames interleaved with releases, one operation in every cycle
    offered_cycles = 0;
    taken_cycles = 0;
    base = int'(free_cells);
    frames_built.delete();
    for (int index = 0; index < 16; index++) begin
      build_frame(index % Ports, $urandom_range(1, 4), frame);
      admit_frame(frame, Ports - 1);
      for (int port = 0; port < int'(Ports); port++)
      if (port != index % Ports) heads[port].push_back(frame.cells[0]);
    end
    for (int index = 0; index < 48; index++) begin
      build_frame(index % Ports, $urandom_range(1, 2), frame);
      drops.push_back(frame);
    end
    drive(heads, drops, 1);
    expect_free(base, "frees interleaved with releases");
    $display("frees and releases: %0d taken in %0d cycles with operations waiting", taken_cycles,
             offered_cycles);
    if (taken_cycles != offered_cycles || taken_cycles != 16 * (Ports - 1) + 48) begin
      $error("release and free throughput below one per cycle");
      errors++;
    end

    splice_under_allocation();
    count_error_phases();
    // The rebuild's start is seen only inside the RTL
`ifndef MTS_NETLIST
    offers_during_flush();
    control_flips();
`endif
    frames_without_cells();
    quota_timing();

    for (int port = 0; port < int'(Ports); port++)
      cfg_quota[port] = port == 3 ? (CellW + 1)'(40) : (CellW + 1)'(300);
    directed = 0;
  endtask

  // Watchdog
  initial begin
    #2000000;
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    if (free_cells != (CellW + 1)'(NumCells)) $fatal(1, "free count %0d after init", free_cells);
    repeat (5000) @(posedge clk);

    // Egress held back until the buffer runs out
    egress_pause = 1;
    repeat (8000) @(posedge clk);
    egress_pause = 0;
    repeat (10000) @(posedge clk);

    // Every port asks for a cell in every cycle it may
    saturate = 1;
    repeat (4000) @(posedge clk);
    saturate = 0;
    if (errors != 0) $fatal(1, "%0d errors with every port requesting", errors);
    repeat (5000) @(posedge clk);

    // Single-bit errors are corrected under traffic
    for (int ram = 0; ram < 3; ram++) inject(ram, 0);
    repeat (5000) @(posedge clk);

    // A double-bit error in each RAM starts a flush under traffic
    for (int ram = 0; ram < 3; ram++) begin
      inject(ram, 1);
      expect_flush(ram);
      repeat (3000) @(posedge clk);
    end

    // Reset in mid-traffic, requests again in the first cycle after it
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    repeat (20000) @(posedge clk);

    // Drain and check every cell came back
    stop = 1;
    repeat (20000) @(posedge clk);
    if (free_cells != (CellW + 1)'(NumCells) || model_free() != int'(NumCells))
      $fatal(1, "free count %0d, model %0d at the end", free_cells, model_free());
    for (int port = 0; port < Ports; port++)
    if (cells_used[port] != '0) $fatal(1, "port %0d still holds %0d cells", port, cells_used[port]);
    // Directed release bursts on the empty buffer
    directed_phases();
    if (free_cells != (CellW + 1)'(NumCells))
      $fatal(1, "free count %0d after the directed phases", free_cells);
    for (int port = 0; port < Ports; port++)
    if (cells_used[port] != '0) $fatal(1, "port %0d still holds %0d cells", port, cells_used[port]);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (frames_done < 500 || quota_denials == 0 || full_denials == 0 || flushes < 3)
      $fatal(
          1,
          "too little done: %0d frames, %0d quota and %0d full denials, %0d flushes",
          frames_done,
          quota_denials,
          full_denials,
          flushes
      );
    $display("frames %0d, releases %0d, quota denials %0d, full denials %0d, flushes %0d",
             frames_done, releases_done, quota_denials, full_denials, flushes);
    $display("longest wait for a cell grant: %0d grants to other ports", longest_wait);
    $display("longest splice after the intake: %0d cycles, longest intake stall: %0d cycles",
             longest_splice, longest_stall);
    $display("TEST PASSED");
    $finish;
  end
endmodule
