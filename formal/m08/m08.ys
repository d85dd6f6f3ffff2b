# Mutant M08 against the RTL, both behind the flush-table wrapper (formal/m08/run.sh)
#
# The mutant also reads the consumer index, the RQ size, the length table and the two flush
# tables while the scanner is idle with no event queued. The scanner takes those words only in its read state, which it enters
# from idle in the cycle after a read that both designs make alike, so the extra reads are
# overwritten before use. We leave the read enables and the read words unmatched (the file
# unmatched) and prove every other net by cut points over two cycles and then induction. The
# argument does not depend on the number of QPs or records, so run.sh sets 16 and 8 to keep
# the run under a minute. The same script on the full-size RTL also passed, in 450 s of one
# thread and 1.6 GB.
#
# The wrapper stands for vdl_rxo_qp, which reads its flush tables only with flush_rd_valid and
# sends flush_pi and flush_cq to vdl_rxo_cmpl alone. Its writes are left free.

read_slang -Ibuild/formal/m08/base/include -Ibuild/formal/m08/base/rxo build/formal/m08/base/common/vdl_fifo.v build/formal/m08/base/common/vdl_pri_enc.v build/formal/m08/base/common/vdl_ram_1r1w.v build/formal/m08/base/rxo/vdl_rxo_cmpl.v formal/m08/m08_env.v --top m08_env
hierarchy -top m08_env
proc
flatten
memory -nomap
memory_map
opt_clean
rename m08_env gold
design -stash gold

read_slang -Ibuild/formal/m08/mutant/rtl/include -Ibuild/formal/m08/mutant/rtl/rxo build/formal/m08/mutant/rtl/common/vdl_fifo.v build/formal/m08/mutant/rtl/common/vdl_pri_enc.v build/formal/m08/mutant/rtl/common/vdl_ram_1r1w.v build/formal/m08/mutant/rtl/rxo/vdl_rxo_cmpl.v formal/m08/m08_env.v --top m08_env
hierarchy -top m08_env
proc
flatten
memory -nomap
memory_map
opt_clean
rename m08_env gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist formal/m08/unmatched gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status
equiv_status -assert
