// slang's extra warning group; -Weverything adds sign and width pedantry that Verilator -Wall already covers
-Wextra
-Werror
--error-limit=0
+incdir+rtl
