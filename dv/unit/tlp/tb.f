rtl/bnv_pkg.sv
rtl/common/bnv_run_bme.sv
rtl/bnv_pcie_rx.sv
rtl/bnv_pcie_tx.sv
rtl/sva/bnv_sva_reset.sv
rtl/sva/bnv_pcie_rx_sva.sv
rtl/sva/bnv_pcie_tx_sva.sv
dv/unit/tlp/tb_tlp.sv
