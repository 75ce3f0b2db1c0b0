# Rows stop well clear of the macros, so every rail segment left beside a macro still
# crosses a core strap outside the macro grid's halo
cut_rows -halo_width_x 6 -halo_width_y 6
