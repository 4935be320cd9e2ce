-F cells.f
-F ram.f
