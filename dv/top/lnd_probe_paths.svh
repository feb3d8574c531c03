// Probe paths into the design

// Hierarchical paths that the cache-state probes read, fixed at integration. They are the only
// places a top-level test looks inside the block.
//   State RAM write of slice s: enable, set (SetsPerSlice sets), entry (lnd_slice_pkg::set_state_t)
`define LND_PROBE_STATE_WE(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.state_ram_wr_en
`define LND_PROBE_STATE_SET(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.state_ram_wr_addr
`define LND_PROBE_STATE_DATA(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.state_ram_wr_data
//   Tag RAM write of slice s: way enables (way_mask_t), set, entry {owner partition, tag}
`define LND_PROBE_TAG_WE(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_ram_we
`define LND_PROBE_TAG_SET(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.set_s0
`define LND_PROBE_TAG_PART(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_ram_wdata.part
`define LND_PROBE_TAG_TAG(s) tb_top.u_dut.g_slice[s].u_slice.u_tag_pipe.tag_ram_wdata.tag
//   Prefill line sent to slice s: valid, ready, request (lnd_pkg::pf_req_t)
`define LND_PROBE_PF_VALID(s) tb_top.u_dut.stash_slice_pf_valid[s]
`define LND_PROBE_PF_READY(s) tb_top.u_dut.slice_stash_pf_ready[s]
`define LND_PROBE_PF_REQ(s) tb_top.u_dut.stash_slice_pf[s]
//   Active masks (lnd_pkg::part_masks_t)
`define LND_PROBE_ACTIVE_MASKS tb_top.u_dut.ctrl_port_masks
//   Data array column RAM of slice s, bank b, granule g (lnd_ram_sp), whose task
//   flip_bits(row, mask) flips stored bits. A line of set S and way W sits in bank S % 4 at
//   row (S / 4) * 16 + W. A stored word is {check[7:0], data[63:0]} of the line's granule g,
//   bytes 8g to 8g+7. The task sits in the scope g_array of the wrapper.
`define LND_PROBE_DATA_RAM(s, b, g) \
  tb_top.u_dut.g_slice[s].u_slice.u_data_array.g_bank[b].g_column[g].u_ram
