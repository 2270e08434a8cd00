# k-induction at depth 6: the induction step closes at 2, and the deeper base case gives a
# concrete trace for a fault that needs a few cycles of setup
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL -I. --blackboxed-module mxu_cmd_pool --blackboxed-module mxu_cmd_check mxu_pkg.sv mxu_ram_1r1w.sv mxu_cmd_check.sv mxu_cmd_pool.sv mxu_sem.sv mxu_cmd.sv mxu_sem_fv.sv --top mxu_sem_fv
cutpoint -blackbox
# cmd_decode_held, cmd_push_answered, cmd_start_in_order and cmd_queue_count speak of the cut
# pool and push checker, so simulation alone checks them
select -assert-count 12 mxu_sem_fv/u_dut.cmd_decode_held mxu_sem_fv/u_dut.cmd_push_answered mxu_sem_fv/u_dut.gen_engine_checks[*].cmd_start_in_order mxu_sem_fv/u_dut.gen_engine_checks[*].cmd_queue_count
chformal -remove mxu_sem_fv/u_dut.cmd_decode_held mxu_sem_fv/u_dut.cmd_push_answered mxu_sem_fv/u_dut.gen_engine_checks[*].cmd_start_in_order mxu_sem_fv/u_dut.gen_engine_checks[*].cmd_queue_count
prep -top mxu_sem_fv

[files]
../rtl/pkg/mxu_pkg.sv
../rtl/common/mxu_assert.svh
../rtl/common/mxu_ram_1r1w.sv
../rtl/cmd/mxu_cmd_check.sv
../rtl/cmd/mxu_cmd_pool.sv
../rtl/cmd/mxu_sem.sv
../rtl/cmd/mxu_cmd.sv
mxu_sem_fv.sv
