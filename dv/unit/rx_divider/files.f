dv/unit/rx_divider/tb_rx_divider.sv
