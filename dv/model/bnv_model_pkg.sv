// Reference model entry points, implemented in bnv_model.c
//
// Checks return 0 when the traffic matches and the number of errors otherwise,
// each printed with a "bnv_model:" prefix. Host addresses are the function's own
// untranslated (IOVA) addresses; a TLP with AT = 10b is mapped back through the
// translations given to bnv_model_ats_map. Dword k of a payload holds the bytes at
// addr+4k .. addr+4k+3, lowest address in bits 7:0, and a 512-bit line or SQE holds
// byte i in bits 8i+7:8i.
package bnv_model_pkg;

  // Setup and configuration mirror

  // clear all state; pool defaults follow the APB reset values
  import "DPI-C" function void bnv_model_reset(
    input int num_func,
    input int num_pool
  );
  // every APB write the firmware model makes (pool, cap, coalescing, SHN_ACK)
  import "DPI-C" function void bnv_model_apb_write(
    input int addr,
    input int unsigned data
  );
  // function sideband as driven into the block, called on every change
  import "DPI-C" function void bnv_model_fn_sideband(
    input int func,
    input int bme,
    input int vf_en,
    input int msix_en,
    input int msix_mask,
    input int mps,
    input int mrrs,
    input int ats_en
  );
  // FLR request pulse driven into the block
  import "DPI-C" function void bnv_model_fn_flr(input int func);
  // fn_flr_done pulse seen from the block (FLR or VF disable finished)
  import "DPI-C" function int bnv_model_fn_flr_done(input int func);
  // allow error outcomes the testbench injected for this function (AXI error, dropped CplD, ATS fail)
  import "DPI-C" function void bnv_model_allow_errors(
    input int func,
    input int enable
  );

  // firmware event popped from EVQ_POP with its EVQ_INFO, checked when it is EV_RESET_DONE
  import "DPI-C" function int bnv_model_fw_event(
    input int func,
    input int code,
    input int unsigned info
  );

  // Memory mirrors

  // every host memory write made by the host driver (not by the block), at the function's IOVA
  import "DPI-C" function void bnv_model_host_mem_write(
    input int func,
    input longint unsigned addr,
    input int unsigned data
  );
  // host memory as the model sees it, for debug
  import "DPI-C" function int unsigned bnv_model_host_mem_read(
    input int func,
    input longint unsigned addr
  );
  // every data buffer write made by the back-end model (not by the block)
  import "DPI-C" function void bnv_model_buf_write(
    input int unsigned addr,
    input bit [511:0] line,
    input longint unsigned strb
  );
  // translation returned by the ATS agent (4 KiB page numbers)
  import "DPI-C" function void bnv_model_ats_map(
    input int func,
    input longint unsigned upage,
    input longint unsigned tpage,
    input int read_ok,
    input int write_ok
  );
  // invalidation request taken on the ATS stream
  import "DPI-C" function void bnv_model_ats_inval(
    input int func,
    input longint unsigned page,
    input int range_log2
  );
  // invalidation completion (ats_cpl) seen from the block
  import "DPI-C" function int bnv_model_ats_inval_done(
    input int func,
    input longint unsigned page,
    input int range_log2
  );

  // Host register accesses

  // host BAR0 write as received: qword-aligned offset, data and byte enables of that qword
  import "DPI-C" function int bnv_model_mmio_write(
    input int func,
    input int offset,
    input longint unsigned data,
    input int byte_en
  );
  // host BAR0 read completion data, checked against registers and CSTS transitions
  import "DPI-C" function int bnv_model_mmio_read(
    input int func,
    input int offset,
    input int byte_en,
    input longint unsigned data
  );

  // Back-end port

  // COMMAND seen on be_cmd
  import "DPI-C" function int bnv_model_be_command(
    input int tag,
    input int func,
    input int sqid,
    input bit [511:0] sqe
  );
  // XFER_DONE seen on be_cmd
  import "DPI-C" function int bnv_model_be_xfer_done(
    input int tag,
    input int status
  );
  // ABORT seen on be_cmd
  import "DPI-C" function int bnv_model_be_abort(
    input int func,
    input int abort_sq,
    input int sqid,
    input int seq
  );
  // XFER sent on be_rsp (handshake)
  import "DPI-C" function int bnv_model_be_xfer(
    input int tag,
    input int to_ctrl,
    input int unsigned offset,
    input int unsigned length,
    input int unsigned total,
    input int unsigned buf_addr
  );
  // COMPLETE sent on be_rsp (handshake)
  import "DPI-C" function int bnv_model_be_complete(
    input int tag,
    input int status,
    input int unsigned dw0,
    input int unsigned dw1
  );
  // ABORT_ACK sent on be_rsp (handshake)
  import "DPI-C" function int bnv_model_be_abort_ack(input int seq);

  // TX stream and AXI

  // MWr leaving TX: at = header AT bits were 2'b10, ndw payload dwords in data[0 .. ndw-1]
  import "DPI-C" function int bnv_model_tx_mwr(
    input int func,
    input longint unsigned addr,
    input int at,
    input int ndw,
    input int unsigned data[1024]
  );
  // MRd leaving TX, nbytes from the Length field, tag selects fetch, list or data
  import "DPI-C" function int bnv_model_tx_mrd(
    input int func,
    input longint unsigned addr,
    input int at,
    input int nbytes,
    input int tag
  );
  // AXI W beat (handshake) with its own address, AWADDR + 64 x beat index
  import "DPI-C" function int bnv_model_axi_write(
    input int unsigned addr,
    input bit [511:0] line,
    input longint unsigned strb
  );
  // AXI read burst (AR handshake)
  import "DPI-C" function int bnv_model_axi_read(
    input int unsigned addr,
    input int beats
  );

  // End of test

  // every prediction met and every command accounted for; returns the error count
  import "DPI-C" function int bnv_model_final_check();
  // errors found so far
  import "DPI-C" function int bnv_model_error_count();
  // text of the most recent error
  import "DPI-C" function string bnv_model_last_error();
  // 0 quiet, 1 one line per command, 2 every call
  import "DPI-C" function void bnv_model_set_verbose(input int level);

endpackage
