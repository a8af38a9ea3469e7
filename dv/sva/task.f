dv/sva/cw_task_checker.sv
dv/sva/cw_task_free_list_checker.sv
dv/sva/cw_task_retain_checker.sv
dv/sva/cw_task_orphan_checker.sv
dv/sva/cw_task_reassign_checker.sv
dv/sva/cw_task_window_checker.sv
