# One core clock at 384 MHz; ASAP7 works in picoseconds

set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports clk]

# MARGINS
# Setup uncertainty covers 30 ps of clock jitter and 20 ps of sign-off
# margin for on-chip variation that the NLDM corners do not model. Before
# the clock tree it adds 50 ps for the skew that the tree will leave. Hold
# uncertainty is 20 ps of margin, plus 30 ps of skew before the tree. The
# clock tree step's hook sets dmi_clock_tree and reads this file again, so
# every later step and the sign-off use the values after the tree.
set setup_margin 50
set hold_margin 20
if { ![info exists dmi_clock_tree] } {
  set setup_margin [expr $setup_margin + 50]
  set hold_margin [expr $hold_margin + 30]
  # An ideal clock edge takes the slew of a tree's leaf buffers
  set_clock_transition 40 [get_clocks core_clock]
}
set_clock_uncertainty -setup $setup_margin [get_clocks core_clock]
set_clock_uncertainty -hold $hold_margin [get_clocks core_clock]

# BLOCK PORTS
# A register on the far side takes at most 40 percent of the cycle. The
# block's ports are named rst, s_*, m_* and csr_*, in the full block and in
# every unit that carries them.
set io_max [expr $clk_period * 0.40]
set io_min [expr $clk_period * 0.05]
proc dmi_block_port { port } {
  set name [get_full_name $port]
  foreach pattern {rst s_* m_* csr_*} {
    if { [string match $pattern $name] } {
      return 1
    }
  }
  return 0
}

set block_inputs {}
set unit_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [dmi_block_port $port] } {
    lappend block_inputs $port
  } else {
    lappend unit_inputs $port
  }
}
set block_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  if { [dmi_block_port $port] } {
    lappend block_outputs $port
  } else {
    lappend unit_outputs $port
  }
}

# PORT DRIVE AND LOAD
# Every input is driven by an x4 buffer, which stands for the far side's
# output buffer, and every output drives 4 fF, about four x1 inputs with
# their wire. The reset is the exception. It fans out to every control register
# and is buffered by the flow only at placement, so before that a driving
# cell would charge the whole fan-out to one buffer. It takes the slew of a
# buffered tree's last stage instead.
set port_driver BUFx4_ASAP7_75t_R
set port_load 4
set driven_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] != "rst" } {
    lappend driven_inputs $port
  }
}
if { [llength $driven_inputs] > 0 } {
  set_driving_cell -lib_cell $port_driver -pin Y $driven_inputs
}
if { [llength [get_ports -quiet rst]] > 0 } {
  set_input_transition 40 [get_ports rst]
}
if { [llength [all_outputs]] > 0 } {
  set_load $port_load [all_outputs]
}

if { [llength $block_inputs] > 0 } {
  set_input_delay -max $io_max -clock core_clock $block_inputs
  set_input_delay -min $io_min -clock core_clock $block_inputs
}
if { [llength $block_outputs] > 0 } {
  set_output_delay -max $io_max -clock core_clock $block_outputs
  set_output_delay -min $io_min -clock core_clock $block_outputs
}

# UNIT PORTS
# A port between two units keeps the 40 percent maximum but no minimum
# delay, because the far side may be a flop with no logic in front of it.
# In the full block both sides sit behind one balanced tree. Before the
# clock tree step neither side has a tree, so the ports use a virtual clock
# with no latency. At the end of that step syn/unit_clock.tcl sets
# dmi_clock_reference to the register clock pin with the least BC arrival
# and reads this file again, and from then on the ports are timed against
# the core clock at that pin. Its arrival comes from the tree at each
# corner, so hold at BC is credited with no more than the fast tree's
# shortest branch. A virtual clock latency cannot follow the corners,
# because OpenSTA takes one latency for all of them.
set unit_clock_args {}
if { [llength $unit_inputs] > 0 || [llength $unit_outputs] > 0 } {
  if { [info exists dmi_clock_reference] } {
    set unit_clock_args [list -clock core_clock -reference_pin [get_pins $dmi_clock_reference]]
  } else {
    create_clock -name unit_clock -period $clk_period
    set unit_clock_args [list -clock unit_clock]
  }
}
if { [llength $unit_inputs] > 0 } {
  set_input_delay -max $io_max {*}$unit_clock_args $unit_inputs
  set_input_delay -min 0 {*}$unit_clock_args $unit_inputs
}
if { [llength $unit_outputs] > 0 } {
  set_output_delay -max $io_max {*}$unit_clock_args $unit_outputs
  set_output_delay -min 0 {*}$unit_clock_args $unit_outputs
}

# SPLIT BUDGETS
# A port on a path that crosses two units in one cycle gets a time at which
# its producer must present it, taken from the full-block synthesis paths.
# The producer's run sees an output delay of the period less that time, and
# the consumer's run an input delay of that time plus a wire allowance of 10
# percent of the period. The two delays of a crossing add up to the period
# plus the allowance, so the two halves of the path get the period less it.
set wire_allowance [expr $clk_period * 0.10]

proc dmi_port_time { patterns arrival } {
  global clk_period wire_allowance unit_clock_args
  foreach port [get_ports -quiet $patterns] {
    if { [get_property $port direction] == "input" } {
      set_input_delay -max [expr $arrival + $wire_allowance] {*}$unit_clock_args $port
    } else {
      set_output_delay -max [expr $clk_period - $arrival] {*}$unit_clock_args $port
    }
  }
}

# Override into the FTQ. The P2 override left the prediction unit 925 ps
# after the clock before placement, and P1 and P3 write the same entry
# fields. The prediction unit is given 1,300 ps, the FTQ the rest.
dmi_port_time {bp_p1_* bp_p2_* bp_p3_*} 1300

# Backend redirect through the FTQ. The redirect port arrives at 40 percent
# of the period and the FTQ's arbitration took about 600 ps after it in the
# full block, so F0's request and the recovery fields leave the FTQ at
# 1,700 ps. The L1I then has what remains to launch its macro reads, and the
# prediction unit to load P1 and launch the recovery read. The flush of a
# backend redirect needs no arbitration.
dmi_port_time {ftq_f0_* ftq_rec_*} 1700
dmi_port_time {ftq_flush_all} 1300

# The partial flush is the registered override flush or a predecode
# correction, which D2 presents from registers and the FTQ checks against
# its live entries. In the second synthesis run of the redirect change the
# pointer left the FTQ at 824 ps from the commit pointer and at 731 ps from
# D2's register. The FTQ's own run also adds the wire allowance to the
# correction pointer on its way in, and the first layout at 800 ps failed
# on that feed-through by 182 ps, so the flush leaves at 1,100 ps. D1 and D2
# name their inputs as the FTQ does, so their stage runs take this budget as
# the L1I and delivery runs do.
dmi_port_time {ftq_partial_flush ftq_partial_flush_ptr} 1100

# Predecode redirect into the FTQ and on to F0. D2 presents it from
# registers, so the FTQ's arbitration and F0's request fit behind it.
dmi_port_time {dl_pdr_*} 300

# The FTQ's ready of the backend redirect into the L1I, which gates the
# redirect read, its refill write yield and F1's load. It is one compare of
# the port's index after the port's 40 percent.
dmi_port_time {ftq_redirect_ready} 1200

# F0 ready from the L1I to the FTQ's fetch pointer
dmi_port_time {ic_f0_ready} 800

# Exit of a redirect target from P1's write into the FTQ, which passes it on
# to the L1I's F1 and F2 registers in the same cycle. It follows the P1
# budget, its wire allowance and one gate.
dmi_port_time {ftq_target_exit_valid ftq_target_offset} 1650

# Whole-packet report of the L1I, from its registers into the FTQ's
# refetch compare
dmi_port_time {ic_whole_valid ic_whole_ptr} 300

# Override exit from the FTQ's registers into the L1I's fetch buffer, F1 and
# F2 exits, the walk withdrawal and the undo of a second line lookup ahead
# of its protection check and AR
dmi_port_time {ftq_ovr_valid ftq_ovr_ptr ftq_ovr_offset} 300

# ITLB lookups from the L1I and the prefetch engine. Both addresses leave
# registers, the L1I's second page after an increment, and the results go
# into registers on the far side behind at most an AND and a compare. The
# lookup itself also starts from csr_satp at 40 percent, so the results
# leave the ITLB at 2,150 ps.
dmi_port_time {ic_tlb_vaddr pf_tlb_vaddr} 600
dmi_port_time {tlb_ppn pf_tlb_hit pf_tlb_ppn pf_tlb_fault} 2150

# The L1I's hit and fault leave the ITLB's lookup without its valid, which
# the L1I applies where F2 loads them. They keep the 2,200 ps that they had
# when the ITLB gated them, so F2's side has room for that gate.
dmi_port_time {tlb_hit tlb_fault} 2200

# Control bits of the fence and monitor unit. They leave its registers, and
# the prefetch engine takes the enable through its pointer select into
# pf_rd_ptr in the same cycle, which the generic 40 percent made miss by
# 198.0 ps in the engine's first run on the clock tree reference.
dmi_port_time {ctrl_*} 300

# The engine's valid gates its hit and fault. The L1I's valids only start a
# walk inside the ITLB, and the L1I gates its own results with them. The
# L1I's valid follows the FTQ flush (f1_named), which reaches the L1I later
# than this, so the L1I run fails here until that term is taken from
# registers.
dmi_port_time {pf_tlb_valid} 1400
dmi_port_time {ic_tlb_valid} 1750

# The prefetch engine's FTQ read. The FTQ pointers leave registers, the
# engine selects the block with a subtract and compare (about 560 ps at WC
# in its own layout) and the enable, the FTQ reads its record and the
# engine forms the line for its T registers. The engine also merges that
# line with the previous one and decides its advance from the record in the
# same cycle, which crosses a third edge, so this chain does not fit until
# the engine registers the record first.
dmi_port_time {ftq_pf_ptr ftq_fetch_ptr ftq_predict_ptr} 300
dmi_port_time {pf_rd_ptr} 1200
dmi_port_time {ftq_pf_start ftq_pf_taken ftq_pf_offset} 1850

# Exit record reads. The pointer leaves D1's register and the record goes
# into D2's exit registers. The load enable is D2's ready, which leaves D2's
# registers through the item count compare and ends in the FTQ's target
# register. That register feeds D2's exit select and the buffer.
dmi_port_time {dl_d1_ptr} 300
dmi_port_time {dl_d2_load} 1000
dmi_port_time {ftq_d1_*} 1000
dmi_port_time {ftq_d2_target} 300

# Prefetched-mark reads of the L1I event block. The prefetch engine's set
# and F2's sets leave registers (the second after an increment), and the
# marks go to the miss unit's victim choice, which ends in registers.
dmi_port_time {pf_set touch_set} 400
dmi_port_time {pf_marks lk_marks} 1900

# STAGE BUDGETS
# The prediction unit is laid out stage by stage, and a stage port name such
# as p1_fire or wr_ready repeats across stages, so each budget below applies
# only in the runs of the stages it names. Both sides of a crossing between
# two stage runs are named, so that its two delays add up to the period plus
# one wire allowance. A pattern that matches no port of a named stage stops
# the SDC read, so a renamed port cannot drop its budget.
# The times were read with make pnr-port-times from the full-block netlist
# of variant F. A producer time is the full-block arrival at the port's net
# plus 150 ps for placement, rounded up to 50 ps, and cut to the slack less
# the wire allowance where that is smaller. An output that its stage reaches
# from one of its own split inputs also carries that input's margin and wire
# allowance (410 ps), because the path crosses two stage edges.
set dmi_design [current_design]

proc dmi_stage_time { designs patterns arrival } {
  global dmi_design
  if { [lsearch -exact $designs $dmi_design] < 0 } {
    return
  }
  foreach pattern $patterns {
    if { [llength [get_ports -quiet $pattern]] == 0 } {
      error "dmi_stage_time: no port $pattern in $dmi_design"
    }
  }
  dmi_port_time $patterns $arrival
}

# Micro BTB lookup. The start leaves the P1 register at 106 ps, and the tag
# match and target select (about 640 ps) give the exit at 747 ps, which P1's
# next-start mux takes back into the same register. The first layout gave the
# start the generic 40 percent and failed on this loop by 625 ps.
dmi_stage_time dmi_ubtb {lookup_start} 300
dmi_stage_time dmi_ubtb {lookup_hit lookup_cfi lookup_target} 1350
dmi_stage_time dmi_ubtb {lookup_use lookup_taken lookup_count lookup_offset} 1300

# Micro BTB update from the training queue. The fields leave registers or a
# short select (upd_start at 141 ps), and the target and counts come later
# from the update formation (860 and 533 ps).
dmi_stage_time dmi_ubtb {upd_valid} 350
dmi_stage_time dmi_ubtb {upd_start upd_taken upd_offset upd_cfi} 300
dmi_stage_time dmi_ubtb {upd_count upd_keep} 700
dmi_stage_time dmi_ubtb {upd_target} 1050
dmi_stage_time dmi_bpu_train {ubtb_upd_valid} 350
dmi_stage_time dmi_bpu_train {ubtb_upd_start ubtb_upd_taken ubtb_upd_offset ubtb_upd_cfi} 300
dmi_stage_time dmi_bpu_train {ubtb_upd_count ubtb_upd_keep} 700
dmi_stage_time dmi_bpu_train {ubtb_upd_target} 1050

# History controls. P1's fire, the override decisions and their counts come
# from the prediction unit's own logic late in the cycle (1,335 to 1,429 ps),
# later than the generic 40 percent. The hold is the FTQ's recovery valid,
# which keeps the FTQ's own time.
dmi_stage_time dmi_bpu_hist {hold} 1700
dmi_stage_time dmi_bpu_hist {advance} 1600
dmi_stage_time dmi_bpu_hist {correct correct_last} 1500
dmi_stage_time dmi_bpu_hist {correct_count} 1300
dmi_stage_time dmi_bpu_hist {p1_count p1_last} 1150
dmi_stage_time dmi_bpu_hist {correct_state} 800
dmi_stage_time dmi_bpu_hist {restore_count} 700
dmi_stage_time dmi_bpu_hist {restore_state} 400
dmi_stage_time dmi_bpu_hist {restore restore_last} 350

# History outputs. The P1 state passes the correction through to the P2
# register (1,366 ps), so it carries the margin and allowance of the
# correction input. The folds leave at 942 ps.
dmi_stage_time dmi_bpu_hist {p1_state} 1950
dmi_stage_time dmi_bpu_hist {p1_pointer} 1250
dmi_stage_time dmi_bpu_hist {tage_folds ittage_folds} 1100

# TAGE lookup and write port. The lookup start is the P1 restart bypass
# (1,221 ps), and the write ready follows P1's fire (1,541 ps) into the
# training queue, so it carries the fire's margin and allowance.
dmi_stage_time dmi_bpu_tage {p1_fire} 1600
dmi_stage_time dmi_bpu_tage {p1_start} 1400
dmi_stage_time dmi_bpu_tage {p1_folds} 1100
dmi_stage_time dmi_bpu_tage {lookup_en} 900
dmi_stage_time dmi_bpu_tage {bim_row wr_valid} 600
dmi_stage_time dmi_bpu_tage {wr_index wr_slots wr_entries} 500
dmi_stage_time dmi_bpu_tage {sweep_valid} 400
dmi_stage_time dmi_bpu_tage {use_alt sweep_row} 300
dmi_stage_time dmi_bpu_tage {wr_ready} 2100
dmi_stage_time dmi_bpu_tage {direction} 950
dmi_stage_time dmi_bpu_tage {alt_pred} 900
dmi_stage_time dmi_bpu_tage {provider} 800
dmi_stage_time dmi_bpu_tage {snapshot} 500

# ITTAGE lookup and write port, timed like the TAGE stage's (ready 1,452 ps).
# The ready's bank compare takes the lookup start across a die that the ten
# macros make large, and its first layout at 2,050 ps missed by 52.5 ps
# after global routing, so it gets the TAGE ready's 2,100 ps. The training
# queue behind it took 226 ps in the full block and keeps 244 ps.
dmi_stage_time dmi_ittage {p1_fire} 1600
dmi_stage_time dmi_ittage {lookup_start} 1400
dmi_stage_time dmi_ittage {hist_folds} 1100
dmi_stage_time dmi_ittage {lookup_en} 900
dmi_stage_time dmi_ittage {wr_index wr_entry} 500
dmi_stage_time dmi_ittage {wr_valid sweep_valid} 400
dmi_stage_time dmi_ittage {p1_sweep} 350
dmi_stage_time dmi_ittage {p3_next p2_valid sweep_row} 300
dmi_stage_time dmi_ittage {wr_ready} 2100
dmi_stage_time dmi_ittage {p3_predict p3_target} 300

# The top bit of the ITTAGE metadata compares the P3 target input with the
# provider's field, so it crosses two stage edges and carries the 410 ps
# margin (1,100 ps). The training queue writes it into its metadata regfile
# behind no logic, so the ITTAGE side is given another 200 ps for the wire
# from the macros to its port, which the first layout at 700 ps missed by
# 312.4 ps.
dmi_stage_time dmi_ittage {p3_meta} 1300

# Training queue ports to the table stages. The write readies are those of
# the TAGE and ITTAGE stages above, and the main BTB and bimodal readies
# follow P1's fire (1,402 and 1,423 ps). The return stack's commit port
# keeps the generic time of the return stack's own run.
dmi_stage_time dmi_bpu_train {tage_wr_ready} 2100
dmi_stage_time dmi_bpu_train {itt_wr_ready} 2100
dmi_stage_time dmi_bpu_train {btb_wr_ready bim_wr_ready} 1600
dmi_stage_time dmi_bpu_train {itt_meta_wr_data} 1300
dmi_stage_time dmi_bpu_train {btb_sweep} 400
dmi_stage_time dmi_bpu_train {meta_wr_valid meta_wr_index} 350
dmi_stage_time dmi_bpu_train {meta_wr_data} 300
dmi_stage_time dmi_bpu_train {btb_wr_entry} 700
dmi_stage_time dmi_bpu_train {btb_wr_way tage_wr_valid} 600
dmi_stage_time dmi_bpu_train {btb_wr_set} 550
dmi_stage_time dmi_bpu_train {tage_wr_index tage_wr_slots tage_wr_entries itt_wr_index itt_wr_entry bim_wr_index} 500
dmi_stage_time dmi_bpu_train {bim_wr_row} 450
dmi_stage_time dmi_bpu_train {btb_wr_valid itt_wr_valid} 400
dmi_stage_time dmi_bpu_train {bim_wr_valid} 350
dmi_stage_time dmi_bpu_train {btb_write_count use_alt} 300

# Delivery stages. A port whose worst full-block path crosses one edge is
# timed as above. Where it crosses two or more stage or unit edges in one
# cycle (a chain), the chain's slack less one wire allowance per edge is
# shared among its parts in proportion to their logic, and each edge time
# is the full-block arrival there plus the shares and allowances before it,
# to 10 ps. An edge of the chain that already has a split time (the FTQ's D2
# read and partial flush) keeps it, and the chain is shared from there. A
# chain that does not fit gets negative shares, so each stage fails on it by
# its own share, and the synthesis note lists it. The ports between the two
# halves of D2 keep the generic unit delays, because their paths have not
# been traced in a full-block run.

# D1 packet. The faults come from F2's PMP check, the whole bit from the
# same check and the second line's hit, and the valid from the fence port
# through the monitor and F2 (a chain). D1 only registers the whole bit.
dmi_stage_time {dmi_d1 dmi_icache} {ic_pkt_ptr ic_pkt_start} 300
dmi_stage_time {dmi_d1 dmi_icache} {ic_pkt_data} 1350
dmi_stage_time {dmi_d1 dmi_icache} {ic_pkt_fault_lo ic_pkt_fault_hi ic_pkt_whole} 1950
dmi_stage_time {dmi_d1 dmi_icache} {ic_pkt_valid} 2000

# D1 and D2 flushes. The flush of every block is the delivery unit's own
# register, so it replaces the FTQ's 1,300 ps that the port name picks up.
# The partial flush keeps the FTQ's time through its port name.
dmi_stage_time {dmi_d1 dmi_d2_exit} {ftq_flush_all} 550

# D2 to D1 and back, or on into the L1I. The ready and the correction leave
# D2's registers, and the packet ready leaves D1's skid entry and D2's
# correction register. These times are still those of the full-block run
# in which the ready and the correction followed the FTQ's D2 read.
dmi_stage_time {dmi_d1 dmi_d2_exit} {d2_hold} 140
dmi_stage_time {dmi_d1 dmi_d2_exit} {straddle_parcel} 470
dmi_stage_time {dmi_d1 dmi_d2_exit} {straddle_ptr} 930
dmi_stage_time {dmi_d1 dmi_d2_exit} {straddle_valid} 960
dmi_stage_time {dmi_d1 dmi_d2_exit} {d2_ready} 1470
dmi_stage_time {dmi_d1 dmi_d2_exit} {d2_correct} 1830
dmi_stage_time {dmi_d1 dmi_icache} {dl_pkt_ready} 1830
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_keep} 2140
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_rec_cfi} 2160
dmi_stage_time {dmi_d1 dmi_d2_lanes} {d1_rec_inst} 2220
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_rec_target} 2240
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_succ} 2250

# The straddle end leaves D2's end register or the pending register through
# one select, so it is timed as a register output.
dmi_stage_time {dmi_d1 dmi_d2_exit} {straddle_end} 300

# D1 to D2's block register. The tail parcel and the short bit follow the
# fault test and the line split of D1's registers.
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_ptr d1_fault_code} 300
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_start} 450
dmi_stage_time {dmi_d1 dmi_d2_lanes} {d1_rec_rvc} 450
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_rec_end} 500
dmi_stage_time {dmi_d1 dmi_d2_lanes} {d1_rec_raw} 550
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_fault_valid} 600
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_fault_offset d1_tail32_n d1_tail32_p d1_short} 700
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_tail_parcel} 750
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_fault_upper_n d1_fault_upper_p} 750
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_fault_slot_n} 850
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_items_n d1_fault_slot_p} 900
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_items_p} 950
dmi_stage_time {dmi_d1 dmi_d2_lanes} {d1_rec_pc} 950
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_item_slot_n} 1650
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_item_end_n d1_item_count_n} 1700
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_item_slot_p d1_item_end_p} 1750
dmi_stage_time {dmi_d1 dmi_d2_exit} {d1_item_count_p} 1800

# Instruction buffer. The lane data leave D2's lane select from registers,
# and the predicted taken bit and target leave D2's exit registers and the
# FTQ's target register. The count still follows the FTQ's partial flush
# through D2 in the same cycle. These times are those of the full-block run
# before the exit record registers, and both sides of each crossing carry
# them. The buffer names its inputs in_* where the D2 halves name the same
# nets lane_*.
dmi_stage_time dmi_ibuf {flush} 300
dmi_stage_time dmi_ibuf {in_ftq_idx} 350
dmi_stage_time dmi_d2_exit {lane_ftq_idx} 350
dmi_stage_time dmi_ibuf {in_offset} 650
dmi_stage_time dmi_d2_exit {lane_offset} 650
dmi_stage_time dmi_ibuf {in_fault in_fault_upper} 900
dmi_stage_time dmi_d2_exit {lane_fault lane_fault_upper} 900
dmi_stage_time dmi_ibuf {in_inst in_rvc in_raw in_cfi in_pc} 950
dmi_stage_time dmi_d2_exit {lane_cfi} 950
dmi_stage_time dmi_d2_lanes {lane_inst lane_rvc lane_raw lane_pc} 950
dmi_stage_time dmi_ibuf {in_write} 1240
dmi_stage_time dmi_d2_exit {lane_write} 1240
dmi_stage_time dmi_ibuf {in_count} 2050
dmi_stage_time dmi_d2_exit {lane_count} 2050
dmi_stage_time dmi_ibuf {in_pred_taken} 2120
dmi_stage_time dmi_d2_exit {lane_pred_taken} 2120
dmi_stage_time dmi_ibuf {in_pred_target} 2130
dmi_stage_time dmi_d2_exit {lane_pred_target} 2130
dmi_stage_time {dmi_ibuf dmi_d2_exit} {space_ok} 260
dmi_stage_time dmi_ibuf {empty} 550
