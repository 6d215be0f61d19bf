-Weverything
-Werror
--error-limit=0
