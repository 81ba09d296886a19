// Full cases over an enum keep their default arm, so that the logic stays defined if the enum gains a value.
-Wno-case-redundant-default
// Casts to a named width are kept where the widths already match, so that they stay right when a parameter changes.
-Wno-useless-cast
