# ============================================================================
# hk_top.sdc  Timing constraints, times in picoseconds
# ============================================================================

# ---- Clock -------------------------------------------------------------------
# 425 MHz
create_clock -name clk -period 2353 [get_ports clk]

# The neighbours' registers are clocked from the same SoC tree as this block,
# so the port delays count from a virtual clock that the layout aligns with
# the arrival of clk at this block's registers.
create_clock -name clk_port -period 2353

# Jitter and the skew left to the SoC's clock tree above the block
set_clock_uncertainty 60 [get_clocks {clk clk_port}]

# ---- Port groups -------------------------------------------------------------
# The groups name their ports one by one, so a new port must be added to one
# of them. Synthesis and sign-off fail on a port left without delays.
set link_inputs  [get_ports {lnk_in_valid lnk_in_ch* lnk_in_hdr* lnk_in_data* lnk_out_crd_rtn*}]
set link_outputs [get_ports {lnk_out_valid lnk_out_ch* lnk_out_hdr* lnk_out_data* lnk_in_crd_rtn*}]

set mem_inputs  [get_ports {mem_awready mem_wready mem_bvalid mem_bid* mem_bresp* mem_arready
                            mem_rvalid mem_rid* mem_rdata* mem_rresp* mem_rlast mem_ruser}]
set mem_outputs [get_ports {mem_awvalid mem_awid* mem_awaddr* mem_awlen* mem_awsize* mem_awburst*
                            mem_awlock mem_awcache* mem_awprot* mem_awqos* mem_wvalid mem_wdata*
                            mem_wstrb* mem_wlast mem_wuser mem_bready mem_arvalid mem_arid*
                            mem_araddr* mem_arlen* mem_arsize* mem_arburst* mem_arlock mem_arcache*
                            mem_arprot* mem_arqos* mem_rready}]

set io_inputs  [get_ports {io_awvalid io_awid* io_awaddr* io_awlen* io_awsize* io_awburst* io_awlock
                           io_awcache* io_awprot* io_awqos* io_awuser* io_wvalid io_wdata* io_wstrb*
                           io_wlast io_bready io_arvalid io_arid* io_araddr* io_arlen* io_arsize*
                           io_arburst* io_arlock io_arcache* io_arprot* io_arqos* io_rready}]
set io_outputs [get_ports {io_awready io_wready io_bvalid io_bid* io_bresp* io_arready io_rvalid
                           io_rid* io_rdata* io_rresp* io_rlast}]

set apb_inputs  [get_ports {apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata*}]
set apb_outputs [get_ports {apb_prdata* apb_pready apb_pslverr irq}]

# ---- Link to the mesh --------------------------------------------------------
# Both ends of the link are registers in the mesh router. The router launches
# late in the cycle after its own crossbar, so 940 ps (40 percent) is left to
# it at the inputs and the same at the outputs for the wire and its setup.
set_input_delay  -max 940 -clock clk_port $link_inputs
set_output_delay -max 940 -clock clk_port $link_outputs

# The router's launch register switches no earlier than its clock-to-output
# delay of 50 ps, and its capture register holds with 50 ps of wire to spare.
set_input_delay  -min 50 -clock clk_port $link_inputs
set_output_delay -min 50 -clock clk_port $link_outputs

# ---- AXI memory port ---------------------------------------------------------
# The memory controller's port is a register slice beside the block, reached
# through the fabric's wire, which is given 40 percent of the cycle each way.
set_input_delay  -max 940 -clock clk_port $mem_inputs
set_output_delay -max 940 -clock clk_port $mem_outputs

# Register slice clock-to-output, and its hold met with 50 ps of wire
set_input_delay  -min 50 -clock clk_port $mem_inputs
set_output_delay -min 50 -clock clk_port $mem_outputs

# ---- AXI I/O port ------------------------------------------------------------
# The I/O master sits behind the SoC's interconnect, whose last stage decodes
# and arbitrates before its register, so the same 40 percent is left to it.
set_input_delay  -max 940 -clock clk_port $io_inputs
set_output_delay -max 940 -clock clk_port $io_outputs

# Interconnect clock-to-output, and its hold met with 50 ps of wire
set_input_delay  -min 50 -clock clk_port $io_inputs
set_output_delay -min 50 -clock clk_port $io_outputs

# ---- APB port ----------------------------------------------------------------
# The APB bridge drives and samples from registers of its own, through the
# peripheral bus decode, so it takes the same share as the other ports.
set_input_delay  -max 940 -clock clk_port $apb_inputs
set_output_delay -max 940 -clock clk_port $apb_outputs

# Bridge clock-to-output, and its hold met with 50 ps of wire
set_input_delay  -min 50 -clock clk_port $apb_inputs
set_output_delay -min 50 -clock clk_port $apb_outputs

# ---- Strap and reset ---------------------------------------------------------
# slice_id is tied off at the SoC level and is constant out of reset. It is
# still timed, with the link budget, so that no path from it goes unchecked.
set_input_delay -max 940 -clock clk_port [get_ports slice_id*]
set_input_delay -min 50  -clock clk_port [get_ports slice_id*]

# The SoC releases rst_n from the register of its reset synchronizer. Inside
# the block rst_n feeds a single register at the edge, and the unit copies and
# their trees are timed from there, so rst_n takes the same 40 percent as the
# other ports. The minimum is the synchronizer's clock-to-output delay.
set_input_delay -max 940 -clock clk_port [get_ports rst_n]
set_input_delay -min 50  -clock clk_port [get_ports rst_n]

# ---- Drive and load ----------------------------------------------------------
# Inputs are driven by a two-times buffer and outputs load 2 fF of pin and
# short wire at the neighbour.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 2.0 [all_outputs]
