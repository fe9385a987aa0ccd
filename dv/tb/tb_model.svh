// Calls into the reference model; every check that reports errors fails the test

class ref_model;
  bit enabled = 1;
  int calls;

  function void check(int errors, string what);
    calls++;
    if (errors != 0) tb_fail($sformatf("reference model, %s: %s", what, bnv_model_last_error()));
  endfunction

  function void reset(int num_func, int num_pool);
    if (enabled) bnv_model_reset(num_func, num_pool);
  endfunction

  function void apb_write(int addr, bit [31:0] data);
    if (enabled) bnv_model_apb_write(addr, data);
  endfunction

  function void sideband(int func, bit bme, bit vf_en, bit msix_en, bit msix_mask, int mps,
                         int mrrs, bit ats_en);
    if (enabled)
      bnv_model_fn_sideband(func, int'(bme), int'(vf_en), int'(msix_en), int'(msix_mask), mps, mrrs,
                            int'(ats_en));
  endfunction

  function void flr(int func);
    if (enabled) bnv_model_fn_flr(func);
  endfunction

  function void flr_done(int func);
    if (enabled) check(bnv_model_fn_flr_done(func), $sformatf("fn_flr_done f%0d", func));
  endfunction

  function void allow_errors(int func, bit enable);
    if (enabled) bnv_model_allow_errors(func, int'(enable));
  endfunction

  function void fw_event(int func, int code, bit [31:0] info);
    if (enabled)
      check(bnv_model_fw_event(func, code, info), $sformatf(
            "firmware event %0d f%0d info 0x%0h", code, func, info));
  endfunction

  function void host_mem_write(int func, longint unsigned addr, bit [31:0] data);
    if (enabled) bnv_model_host_mem_write(func, addr, data);
  endfunction

  function void buf_write(longint unsigned addr, bit [511:0] line, bit [63:0] strb);
    if (enabled) bnv_model_buf_write(int'(addr), line, strb);
  endfunction

  function void ats_map(int func, longint unsigned upage, longint unsigned tpage, bit read_ok,
                        bit write_ok);
    if (enabled) bnv_model_ats_map(func, upage, tpage, int'(read_ok), int'(write_ok));
  endfunction

  function void ats_inval(int func, longint unsigned page, int range_log2);
    if (enabled) bnv_model_ats_inval(func, page, range_log2);
  endfunction

  function void ats_inval_done(int func, longint unsigned page, int range_log2);
    if (enabled)
      check(bnv_model_ats_inval_done(func, page, range_log2), $sformatf("ats_cpl f%0d", func));
  endfunction

  function void mmio_write(int func, int offset, bit [63:0] data, bit [7:0] byte_en);
    if (enabled)
      check(bnv_model_mmio_write(func, offset, data, int'(byte_en)), $sformatf(
            "MMIO write f%0d 0x%0h", func, offset));
  endfunction

  function void mmio_read(int func, int offset, bit [7:0] byte_en, bit [63:0] data);
    if (enabled)
      check(bnv_model_mmio_read(func, offset, int'(byte_en), data), $sformatf(
            "MMIO read f%0d 0x%0h", func, offset));
  endfunction

  function void be_command(int tag, int func, int sqid, bit [511:0] sqe);
    if (enabled)
      check(bnv_model_be_command(tag, func, sqid, sqe), $sformatf("COMMAND tag %0d", tag));
  endfunction

  function void be_xfer_done(int tag, int status);
    if (enabled) check(bnv_model_be_xfer_done(tag, status), $sformatf("XFER_DONE tag %0d", tag));
  endfunction

  function void be_abort(int func, bit abort_sq, int sqid, int seq);
    if (enabled)
      check(bnv_model_be_abort(func, int'(abort_sq), sqid, seq), $sformatf("ABORT f%0d", func));
  endfunction

  function void be_xfer(be_rsp_t m);
    if (enabled)
      check(bnv_model_be_xfer(
            int'(m.tag), int'(m.to_ctrl), m.offset, 32'(m.length), m.total, 32'(m.buf_addr)),
            $sformatf("XFER tag %0d", m.tag));
  endfunction

  function void be_complete(be_rsp_t m);
    if (enabled)
      check(bnv_model_be_complete(int'(m.tag), int'(m.status), m.dw0, m.dw1), $sformatf(
            "COMPLETE tag %0d", m.tag));
  endfunction

  function void be_abort_ack(int seq);
    if (enabled) check(bnv_model_be_abort_ack(seq), $sformatf("ABORT_ACK %0d", seq));
  endfunction

  function void tx_mwr(int func, longint unsigned addr, bit at, int ndw, ref bit [31:0] words[$],
                       input int first);
    int unsigned data[1024];
    if (!enabled) return;
    for (int i = 0; i < ndw; i++) data[i] = words[first+i];
    check(bnv_model_tx_mwr(func, addr, int'(at), ndw, data), $sformatf(
          "TX MWr f%0d 0x%0h", func, addr));
  endfunction

  function void tx_mrd(int func, longint unsigned addr, bit at, int nbytes, int tag);
    if (enabled)
      check(bnv_model_tx_mrd(func, addr, int'(at), nbytes, tag), $sformatf(
            "TX MRd f%0d 0x%0h", func, addr));
  endfunction

  function void axi_write(longint unsigned addr, bit [511:0] line, bit [63:0] strb);
    if (enabled) check(bnv_model_axi_write(int'(addr), line, strb), $sformatf("AXI W 0x%0h", addr));
  endfunction

  function void axi_read(longint unsigned addr, int beats);
    if (enabled) check(bnv_model_axi_read(int'(addr), beats), $sformatf("AXI AR 0x%0h", addr));
  endfunction

  function void final_check();
    if (enabled) check(bnv_model_final_check(), "final check");
  endfunction
endclass

ref_model rm;
