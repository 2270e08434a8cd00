rtl/acc/mxu_acc.sv
