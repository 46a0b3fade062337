// Write and read log of the RAM macro models, and bit flips aimed at logged words
package mts_tb_probe_pkg;
  typedef struct {
    int probe;
    int address;
    longint at;
  } access_t;

  // Probes register their path at time 0, so a test finds the macros of one RAM by the
  // instance names that the upset sites use
  string probe_path[$];
  int probe_depth[$];
  bit logging;
  access_t writes[$];

  // Flipped words and the reads that found them still flipped
  bit tracking;
  bit flipped[int][int];
  int flipped_reads[int];
  int flip_probe;
  int flip_address;
  int flip_bit_index;
  event flip_request;
  event flip_done;

  // One word watched for its next read
  int watch_probe = -1;
  int watch_address;
  event watch_hit;

  function automatic int register_probe(string path, int depth);
    probe_path.push_back(path);
    probe_depth.push_back(depth);
    return probe_path.size() - 1;
  endfunction

  function automatic void note_write(int probe, int address, longint at);
    if (logging) writes.push_back('{probe, address, at});
    if (flipped.exists(probe) && flipped[probe].exists(address)) flipped[probe].delete(address);
  endfunction

  function automatic void note_read(int probe, int address);
    if (probe == watch_probe && address == watch_address)->watch_hit;
    if (tracking && flipped.exists(probe) && flipped[probe].exists(address)) begin
      if (!flipped_reads.exists(probe)) flipped_reads[probe] = 0;
      flipped_reads[probe]++;
    end
  endfunction

  function automatic bit path_has(int probe, string name);
    string path = probe_path[probe];
    for (int i = 0; i + name.len() <= path.len(); i++)
    if (path.substr(i, i + name.len() - 1) == name) return 1;
    return 0;
  endfunction
endpackage

// Ports are the macro's own pins, connected by the bind
module mts_tb_ram_probe #(
    parameter int DEPTH = 1
) (
    input logic clk,
    input logic write,
    input logic read,
    input int   write_address,
    input int   read_address
);
  import mts_tb_probe_pkg::*;
  int index = -1;
  longint edges;

  initial index = register_probe($sformatf("%m"), DEPTH);

  always @(posedge clk) begin
    edges <= edges + 1;
    if (write === 1'b1) note_write(index, write_address, edges);
    if (read === 1'b1) note_read(index, read_address);
  end
endmodule

// One flip hook per macro model, since the flip reaches the model's own task by its module name
`define MTS_TB_FLIP_HOOK(MACRO, MACRO_DEPTH) \
module mts_tb_flip_``MACRO ( \
    input logic clk, \
    input logic write, \
    input logic read, \
    input int   write_address, \
    input int   read_address \
); \
  mts_tb_ram_probe #( \
      .DEPTH(MACRO_DEPTH) \
  ) u_log ( \
      .clk(clk), \
      .write(write), \
      .read(read), \
      .write_address(write_address), \
      .read_address(read_address) \
  ); \
  always @(mts_tb_probe_pkg::flip_request) \
    if (mts_tb_probe_pkg::flip_probe == u_log.index) begin \
      MACRO.flip_bit(mts_tb_probe_pkg::flip_address, mts_tb_probe_pkg::flip_bit_index); \
      mts_tb_probe_pkg::flipped[u_log.index][mts_tb_probe_pkg::flip_address] = 1; \
      ->mts_tb_probe_pkg::flip_done; \
    end \
endmodule

`MTS_TB_FLIP_HOOK(fakeram7_128x64, 128)
`MTS_TB_FLIP_HOOK(fakeram7_2048x39, 2048)
`MTS_TB_FLIP_HOOK(fakeram7_256x256, 256)
`MTS_TB_FLIP_HOOK(fakeram7_256x32, 256)
`MTS_TB_FLIP_HOOK(fakeram7_256x34, 256)
`MTS_TB_FLIP_HOOK(fakeram7_64x21, 64)
`MTS_TB_FLIP_HOOK(fakeram7_64x25, 64)
`MTS_TB_FLIP_HOOK(fakeram7_64x256, 64)
`MTS_TB_FLIP_HOOK(fakeram7_64x28, 64)
`MTS_TB_FLIP_HOOK(fakeregfile_128x64, 128)
`MTS_TB_FLIP_HOOK(fakeregfile_32x46, 32)
`MTS_TB_FLIP_HOOK(fakeregfile_64x64, 64)

`define MTS_TB_BIND_RAM(MACRO) \
  bind MACRO mts_tb_flip_``MACRO u_tb_probe ( \
      .clk(clk), \
      .write(ce_in && we_in), \
      .read(ce_in && !we_in), \
      .write_address(int'(addr_in)), \
      .read_address(int'(addr_in)) \
  );

// A register file writes with a bit mask, so only whole-word writes count as writes here
`define MTS_TB_BIND_REGFILE(MACRO) \
  bind MACRO mts_tb_flip_``MACRO u_tb_probe ( \
      .clk(wclk), \
      .write(wen_in && &wmask_in), \
      .read(ren_in), \
      .write_address(int'(waddr_in)), \
      .read_address(int'(raddr_in)) \
  );

`MTS_TB_BIND_RAM(fakeram7_128x64)
`MTS_TB_BIND_RAM(fakeram7_2048x39)
`MTS_TB_BIND_RAM(fakeram7_256x256)
`MTS_TB_BIND_RAM(fakeram7_256x32)
`MTS_TB_BIND_RAM(fakeram7_256x34)
`MTS_TB_BIND_RAM(fakeram7_64x21)
`MTS_TB_BIND_RAM(fakeram7_64x25)
`MTS_TB_BIND_RAM(fakeram7_64x256)
`MTS_TB_BIND_RAM(fakeram7_64x28)
`MTS_TB_BIND_REGFILE(fakeregfile_128x64)
`MTS_TB_BIND_REGFILE(fakeregfile_32x46)
`MTS_TB_BIND_REGFILE(fakeregfile_64x64)
