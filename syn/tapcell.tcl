# The rails of a row reach the power grid only where a TopMetal1 stripe crosses them (75.6 um
# pitch, 2.2 um wide). A row left shorter than that between two macros would be filled with
# cells that float, so such rows are removed.
cut_rows -row_min_width 78
