-F codegen.f
-F trkeng.f
