-Wno-unused-package-parameter   // package constants serve every unit, so one build uses only some
-Wno-unused-package-typedef     // package types serve every unit, so one build uses only some
-Wno-unused-package-subroutine  // package functions serve every unit, so one build uses only some
-Wno-unused-def                 // a list names every module of a build, and a unit lint elaborates only one of them
