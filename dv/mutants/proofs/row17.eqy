# same_queue_r differs only in the cycle after a reset, where it reaches nothing
# but the dequeue event payload while o_evt_deq_valid is low. that payload is
# compared only under its valid (zero otherwise in both designs), and
# same_queue_r, the event path and the valid pipeline are unmatched. the rams
# keep their simulated flop arrays, which eqy cuts at the array, because a black
# box would cut wr_valid_r at u_desc.i_re. the free list is a black box with
# proved inputs and is not elaborated, which drops its simulation-only check

[gold]
read_slang --no-synthesis-define --ignore-assertions --blackboxed-module sht_qm_desc_free --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/qm/sht_qm_pkg.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/qm/sht_qm_desc_free.sv gold/rtl/qm/sht_qm_enq.sv gold/rtl/qm/sht_qm_deq.sv gold/rtl/qm/sht_qm.sv --top sht_qm
hierarchy -top sht_qm
proc
abstract -value -enablen o_evt_deq_valid sht_qm/w:o_evt_deq
delete t:$anyseq
setundef -undriven -zero sht_qm
flatten
memory_collect
opt_clean

[gate]
read_slang --no-synthesis-define --ignore-assertions --blackboxed-module sht_qm_desc_free --keep-hierarchy gold/rtl/common/sht_pkg.sv gold/rtl/qm/sht_qm_pkg.sv gold/rtl/ram/sht_ram_1r1w.sv gold/rtl/qm/sht_qm_desc_free.sv gold/rtl/qm/sht_qm_enq.sv gold/rtl/qm/sht_qm_deq.sv gate/rtl/qm/sht_qm.sv --top sht_qm
hierarchy -top sht_qm
proc
abstract -value -enablen o_evt_deq_valid sht_qm/w:o_evt_deq
delete t:$anyseq
setundef -undriven -zero sht_qm
flatten
memory_collect
opt_clean

[match *]
gold-nomatch same_queue_r
gate-nomatch same_queue_r
gold-nomatch u_deq.i_same_queue
gate-nomatch u_deq.i_same_queue
gold-nomatch u_deq.h_add
gate-nomatch u_deq.h_add
gold-nomatch u_deq.splice
gate-nomatch u_deq.splice
gold-nomatch u_deq.add_cells
gate-nomatch u_deq.add_cells
gold-nomatch u_deq.t_cells
gate-nomatch u_deq.t_cells
gold-nomatch u_deq.new_evt
gate-nomatch u_deq.new_evt
gold-nomatch u_deq.evt_r
gate-nomatch u_deq.evt_r
gold-nomatch u_deq.o_evt
gate-nomatch u_deq.o_evt
gold-nomatch u_deq.x_valid_r
gate-nomatch u_deq.x_valid_r
gold-nomatch u_deq.o_x_valid
gate-nomatch u_deq.o_x_valid
gold-nomatch deq_x_valid
gate-nomatch deq_x_valid
gold-nomatch u_enq.i_deq_x_valid
gate-nomatch u_enq.i_deq_x_valid
gold-nomatch u_deq.wr_valid_r
gate-nomatch u_deq.wr_valid_r
gold-nomatch u_deq.o_wr_valid
gate-nomatch u_deq.o_wr_valid
gold-nomatch deq_wr_valid
gate-nomatch deq_wr_valid
gold-nomatch u_enq.i_deq_wr_valid
gate-nomatch u_enq.i_deq_wr_valid
gold-nomatch u_deq.u_desc.i_re
gate-nomatch u_deq.u_desc.i_re
gold-nomatch u_deq.o_evt_valid
gate-nomatch u_deq.o_evt_valid

[collect *]
join *

[partition *]
merge o_evt_deq*

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
