script syn/elab_check.ys
flatten
opt_clean
check -assert
