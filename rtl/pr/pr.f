rtl/pr/dw_pr_tree.v
rtl/pr/dw_pr.v
