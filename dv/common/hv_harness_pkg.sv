// ============================================================================
// hv_harness_pkg.sv : stream files and picture layout for hv_top benches
// ============================================================================

package hv_harness_pkg;

  import hv_pkg::*;
  import hv_tb_pkg::*;

  // ==========================================================================
  // Files and bitstreams
  // ==========================================================================

  function automatic bit read_file(string path, ref byte unsigned bytes[$]);
    int handle;
    int value;
    handle = $fopen(path, "rb");
    if (handle == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 0;
    end
    bytes.delete();
    value = $fgetc(handle);
    while (value >= 0) begin
      bytes.push_back(byte'(value));
      value = $fgetc(handle);
    end
    $fclose(handle);
    return 1;
  endfunction

  // The tail of the last beat is zeroed
  function automatic void write_bitstream(hv_dram_store dram, longint unsigned base,
                                          byte unsigned data[$]);
    for (int unsigned offset = 0; offset < data.size(); offset += 16) begin
      logic [AXI_DATA_W-1:0] beat;
      beat = '0;
      for (int b = 0; b < 16; b++) begin
        if (offset + b < data.size()) beat[8*b+:8] = data[offset+b];
      end
      dram.write_beat(AXI_ADDR_W'(base + offset), beat);
    end
  endfunction

  // ==========================================================================
  // Decoded pictures
  // ==========================================================================

  // One output picture: its frame slot and NV12 copy
  typedef struct {
    int              width_mbs;
    int              height_mbs;
    int              crop_x;
    int              crop_y;
    int              crop_h;
    int              slot;
    longint unsigned slot_base;
    longint unsigned nv12_base;
    int unsigned     nv12_stride;
  } picture_place_t;

  function automatic byte unsigned dram_byte(hv_dram_store dram, longint unsigned addr);
    logic [AXI_DATA_W-1:0] beat;
    beat = dram.read_beat(AXI_ADDR_W'(addr));
    return beat[8*addr[3:0]+:8];
  endfunction

  // Byte offset of a sample in the tiled slot, before the bank pattern
  function automatic longint unsigned tile_offset(int width_mbs, int height_mbs, int plane, int x,
                                                  int y);
    longint unsigned mbs;
    longint unsigned mb;
    int              xx;
    int              yy;
    mbs = longint'(width_mbs) * height_mbs;
    if (plane == 0) begin
      mb = longint'(y / 16) * width_mbs + x / 16;
      xx = x % 16;
      yy = y % 16;
      return 256 * mb + 16 * (8 * (xx / 8) + yy / 2) + 8 * (yy % 2) + xx % 8;
    end
    mb = longint'(y / 8) * width_mbs + x / 8;
    xx = x % 8;
    yy = y % 8;
    return 256 * mbs + 128 * mb + 8 * (8 * (xx / 4) + yy) + 2 * (xx % 4) + (plane - 1);
  endfunction

  // Sample of the cropped picture (plane 0 luma, 1 Cb, 2 Cr) in the slot and
  // in the NV12 copy
  function automatic void picture_sample(hv_dram_store dram, dram_map_t map,
                                         picture_place_t place, int plane, int x, int y,
                                         output byte unsigned tiled, output byte unsigned linear);
    int px;
    int py;
    px     = x + ((plane == 0) ? place.crop_x : place.crop_x / 2);
    py     = y + ((plane == 0) ? place.crop_y : place.crop_y / 2);
    tiled  = dram_byte(dram, swizzle(AXI_ADDR_W'(place.slot_base +
                                                  tile_offset(place.width_mbs, place.height_mbs,
                                                              plane, px, py)),
                                     SLOT_W'(place.slot), map));
    if (plane == 0) begin
      linear = dram_byte(dram, place.nv12_base + longint'(y) * place.nv12_stride + x);
    end else begin
      linear = dram_byte(dram, place.nv12_base + longint'(place.nv12_stride) * place.crop_h +
                               longint'(y) * place.nv12_stride + 2 * x + plane - 1);
    end
  endfunction

endpackage
